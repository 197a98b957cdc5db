Rancocas streaming-scan network design
=====================================

The network is built from six units. The register file and the session
controller sit beside the bus. The bus itself is a chain of flop stages: the
input stage, then each host's node, each followed by its repeater stages. The
specification of what you see at the ports is the interface specification of
the streaming-scan network. This page gives the unit boundaries and the cycle
contracts between the units.

.. code-block:: none

    APB --> rlb_ssn_regfile --cfg_if (shadow, per host)--> ctrl, hosts
               ^ stat_if: requests, status, results
               |
            rlb_ssn_ctrl --ctl_if: clear, start, abort--> every host
               |  marker
               v
    ssn_in --> input stage --> host 0 --> hop 0 --> host 1 --> ... --> ssn_out
                                |
                                +-- rlb_ssn_node: position, slice runs, funnel, insertion
                                +-- rlb_ssn_scan: chan_in, scan_en, shift_en, capture_en,
                                                  sample, compare, results

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``rlb_ssn_regfile``
     - APB4 slave, staging and shadow configuration, status, per-host result
       reads, interrupt, build registers
   * - ``rlb_ssn_ctrl``
     - start and abort, configuration check with the pairwise overlap check and
       the capture-window product, marker, session end, ``done``, ``pass``,
       ``fail``, ``ssn_active``, progress, drain
   * - ``rlb_ssn_hop``
     - 0 to 2 flop stages of data, valid and marker; the input stage is a hop
       of one stage whose marker comes from the controller
   * - ``rlb_ssn_host``
     - wrapper of one node and one scan unit
   * - ``rlb_ssn_node``
     - bus stages with valid and marker, packet position, the two slice runs of
       a word, funnel into the slice buffer, packet kinds, insertion of out
       bits, fixed latency of 4
   * - ``rlb_ssn_scan``
     - ``chan_in`` flops, ``shift_en``, ``scan_en`` and ``capture_en``
       sequencing, sample, compare with mask, first-fail record, saturating
       count, finished

There is no RAM. Assertions sit in ``rlb_ssn_*_checker`` modules bound to the
units (``rtl/ssn/checkers``).

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Interface
     - Between
     - Signals
   * - ``rlb_ssn_cfg_if``
     - regfile to ctrl and hosts
     - shadow ``session`` and ``host[h]``, ``shadow_load`` from ctrl
   * - ``rlb_ssn_stat_if``
     - regfile and ctrl
     - ``apb_start`` and ``apb_abort`` in the write's decision cycle,
       ``status``, ``cfg_error``, ``progress``, ``events``, and
       ``host_result[h]`` copied from the hosts by the top
   * - ``rlb_ssn_ctl_if``
     - ctrl to hosts and input stage
     - ``clear``, ``start``, ``marker``, ``abort_session``, and ``capture[h]``
       back, copied from the hosts by the top
   * - ``rlb_ssn_bus_if``
     - one bus link
     - ``data``, ``valid``, ``marker``, all from flops
   * - ``rlb_ssn_scan_if``
     - node to scan inside a host
     - ``slice_valid``, ``kind``, ``last_shift``, ``slice``, and
       ``out_bits``, ``out_bits_prev`` back
   * - ``rlb_ssn_result_if``
     - one host to the top
     - ``result`` (finished, fail, count, first fail) and ``capture``

Every element of a shared array has one driver: each host drives its own
``rlb_ssn_result_if``, and the top copies it into ``stat_if.host_result`` and
``ctl_if.capture``.

Controller contract
-------------------

Cycle names are those of the specification.

* ``stat.apb_start`` or ``apb_abort`` is high in the request cycle *R* or *Q*.
  The controller registers it and arbitrates in *R* + 1 or *Q* + 1.
* For an accepted start, ``cfg.shadow_load`` and ``ctl.clear`` are high in
  *R* + 1. The register file loads the shadow and the hosts clear their results
  at the end of that cycle.
* The check runs from *R* + 2 and decides at the end of *K* − 1, with *K* =
  *R* + ``NUM_HOSTS`` + 4. The overlap check compares one host with every other
  host per cycle, and the window product is one registered multiply of
  (``C`` + 1) by ``PACKET_BITS`` against the constant multiple ``WINDOW`` ·
  ``BW``.
* ``ctl.start`` is high in *K* − 1 = *B* − 1 of an accepted start. ``ctl.marker``
  is high in cycle *A* exactly, and ``ssn_active`` rises in *A*.
* ``ctl.abort_session`` is high in *Q* + 1 of an abort that acts. The drain counter
  then runs for ``NETWORK_LATENCY`` cycles.
* ``done`` rises in *F* + 1, where *F* is the first cycle in which every active
  host's ``result.finished`` is high, unless an abort was arbitrated in *F*
  or earlier.

Host contract
-------------

The shadow configuration does not change from cycle *R* + 2 until the session
ends, so a host can register constants derived from it before ``ctl.start``.

The node's input stage is the upstream flop (the input stage, a hop or the
previous node), so a host sees a word in cycle *t* while it sits on ``bus_in``.
The node keeps three internal stages and its ``bus_out`` flop: the word leaves
in cycle *t* + 4.

Node
~~~~

* Position: ``pos`` is the packet bit of bit 0 of the next valid word. It is
  zero at ``ctl.start`` and advances by ``BW`` per word taken, word 0
  included, wrapping with one compare and one subtract of ``PACKET_BITS``.
* Runs: a word at position ``pos`` holds packet bits [``pos``,
  min(``pos`` + ``BW``, ``PACKET_BITS``)) of the current packet (run A) and,
  when ``pos`` + ``BW`` > ``PACKET_BITS``, bits [0, ``pos`` + ``BW`` −
  ``PACKET_BITS``) of the next (run B). Because ``PACKET_BITS`` ≥ ``BW``, at
  most one slice completes per word, in run A or in run B. The shift amounts
  and run bounds of the next valid word are registered a cycle ahead, from
  ``pos`` after the update.
* Funnel: in cycle *t* the word's slice bits are shifted into the slice buffer.
  A completed slice is registered into ``scan_if`` at the end of *t*, with
  ``slice_valid``, its packet ``kind`` and ``last_shift`` for the last shift
  packet of a pattern, while run B starts the buffer of the next slice.
* Insertion: in cycle *t* + 3, slice bits [0, ``OUT_BITS``) of an active
  unload host's shift-type packets in the word are replaced by out bits. The bits of a shift
  or final unload slice that completes in that word take ``out_bits_prev``,
  because the shift that its completion starts has just replaced
  ``out_bits``. Every other slice run takes ``out_bits``.
* Alignment: ``ctl.start`` arms the node, the marker slot arms word 0, and the
  first valid word at or after it is word 0. The node disarms after the
  trailer's slice and on ``ctl.abort_session``. A further marker before the
  node disarms is ignored.

Scan unit
~~~~~~~~~

* With ``slice_valid`` high in *t* + 1 for a shift or final unload packet,
  ``chan_in`` and ``shift_en`` are set at the end of *t* + 1, and ``chan_out``
  is sampled at the end of *t* + 2. ``out_bits`` takes the sample, or zero for
  samples 0 to ``S`` − 1, and ``out_bits_prev`` takes the old ``out_bits``.
* The expected and mask bits are held from the end of *t* + 1 and compared in
  *t* + 2 with the raw sample register, which still holds sample *k*. The result
  registers change at the end of *t* + 2.
* ``last_shift`` starts the capture window of the specification from the shift
  cycle. ``result.capture`` is high in the cycle of the window's first
  ``capture_en`` pulse.
* After the trailer's compare, ``result.finished`` and the fall of ``scan_en``
  take effect at the end of *t* + 3.
* ``ctl.clear`` zeroes the results, ``ctl.start`` zeroes ``chan_in`` of every
  host and raises ``scan_en`` of an active host, and ``ctl.abort_session`` stops every core-side
  pulse and result update from the next cycle.
