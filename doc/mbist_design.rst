Rancocas SRAM BIST design
=========================

The block is six units under ``rlb_mbist_top``, with one port and one analyzer
per memory. The register file owns the APB port, every software-visible
register, the fail counters and the repair registers. The controller owns the
session state, the pass schedule and the result ports. The sequencer turns the
algorithm into one slot per cycle, which every memory port follows in its own
geometry. Units talk only through the SystemVerilog interfaces in
``rtl/mbist/``, and the top level has flat ports and no logic.

.. code-block:: text

    APB ──► rlb_mbist_regfile ──cfg_if──────────────────────► ctrl, seq, ports
              ▲  stat_if   ▲ log_if        ▲ fail_if (counts)
              ▼            │               │
    sm_* ──► rlb_mbist_ctrl ──seq_if──► rlb_mbist_seq ──op_if──► rlb_mbist_port[m] ──► mem_*
              │   ▲ port_if (test_en, repair mode, marks)         │ fail_if
              │   └──────────────────────────────────────────────┤
              └── bira_if (clear, limits) ──► rlb_mbist_bira[m] ◄─┘
                                              rlb_mbist_fail_log ◄── fail_if

Cycle names follow the interface specification: *R* is a start's request
cycle, *B* = *R* + 4, *P* the first cycle of a pass, *Z* its last slot at the
memory pins, *E* the cycle in which ``done`` rises, *Q* an abort's request cycle
and ``MAX_RL`` the build's largest read latency. The controller decides the
next pass in cycle *D* = *Z* + ``MAX_RL`` + 4, so *P* of the next pass, or *E*,
is *D* + 2.

Unit interfaces
---------------

cfg_if
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``cfg``
     - regfile
     - shadow configuration, loaded at the end of a cycle with
       ``shadow_load`` high and stable otherwise; unimplemented background bits
       are zero
   * - ``shadow_load``
     - ctrl
     - high in cycle *R* + 1 of a start that wins arbitration
   * - ``algorithm``
     - regfile
     - live table, changed only by APB writes while idle
   * - ``repair_regs``
     - regfile
     - live repair registers, unimplemented slots and bits zero

stat_if
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``apb_start``, ``apb_abort``
     - regfile
     - high in the decision cycle of an accepted ``CTRL`` write with the bit
       set (this is cycle *R* or *Q*)
   * - ``status``, ``cfg_error``, ``mem_result``
     - ctrl
     - registered, the values that the registers show in the same cycle
   * - ``events``
     - ctrl
     - bit *i* high in the cycle whose end sets ``IRQ_STATUS`` bit *i*, the
       same edge that makes the matching status visible; ``LOG_DROP`` is not
       driven here
   * - ``session_clear``
     - ctrl
     - high in cycle *R* + 1 of a winning start; clears ``MEM_FAILS``
   * - ``commit``, ``commit_mask``, ``commit_value``
     - ctrl
     - high in cycle *E* - 1 of a repair session that no abort has ended, and
       low when an abort wins arbitration in that cycle; the register file
       writes the masked memories' repair registers at its end, unless
       ``repair_rst_n`` or ``rst_n`` is low

seq_if and op_if
~~~~~~~~~~~~~~~~

``seq_if.start`` is high in cycle *P*, with ``max_words``, ``retest`` and
``round`` stable from *P* - 1 to the end of the pass. The sequencer puts slot
*n* of the pass on ``op_if`` in cycle *P* + 1 + *n*, one slot per cycle with no
gap across addresses, elements, pauses and backgrounds, and raises
``seq_if.last`` with the last slot. ``op_if.slot`` is high for every slot,
``access`` for a March operation, ``element_first`` for the first slot of a
March element and ``step`` for the last operation of an address step.
``down``, ``write``, ``invert`` and ``tag`` describe the operation.
``seq_if.halt``, high in cycle *Q* + 2, ends the pass at once: no slot follows
in *Q* + 3.

port_if
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``test_en[m]``
     - ctrl
     - ``mem_test_en[m]`` one cycle later
   * - ``active[m]``
     - ctrl
     - memory *m* takes the slots of the pass; stable from *P* - 1 to *D*
   * - ``load_repair[m]``, ``repair_mode[m]``
     - ctrl
     - high in *P* - 1 of a pass of memory *m*, and in *E* - 1 of a repair
       session for every selected memory, with the mode of its committed value
       (``REPAIR_REGISTERS`` where the commit leaves the registers alone)
       unless an abort wins arbitration in that cycle: the repair outputs load
       the mode's value at its end. While ``rst_n`` is low, and otherwise
       while ``test_en[m]`` is low, they load the repair registers every
       cycle
   * - ``flush``
     - ctrl
     - high in cycle *Q* + 2: no access from *Q* + 3 and every read in flight
       is discarded, so no fail event appears from *Q* + 3
   * - ``mark_row[m]``, ``mark_io[m]``
     - port, through the top
     - spares that a retest fail event marks, in the cycle of the event

The port registers its memory outputs from ``op_if`` (slot in *t*, pins in
*t* + 1). A read in cycle *s* returns in *s* + ``RL``, is registered at the
input in *s* + ``RL`` + 1 and compared there, and its fail event is on
``fail_if`` in *s* + ``RL`` + 2.

mem_if, fail_if, bira_if and log_if
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each memory's port and analyzer share one ``mem_if``: the port drives the fail
event and the retest marks, and the analyzer drives its results. The top level
copies these into element *m* of ``fail_if``, ``port_if`` and ``bira_if``, so
that every element of a shared bus has one driver. A unit that drove its own
element of a shared array would, in a flow that keeps the hierarchy, drive the
whole array and conflict with the other units.

``fail_if.fail[m]`` carries at most one registered fail event per memory and
cycle. Every unit that takes it (the analyzer, the controller, the fail
counters and the log) acts at the end of that cycle.

``bira_if.clear[m]`` is high in *P* - 1 of an analysis pass of memory *m*, with
``good_rows`` and ``good_ios`` stable from then to the end of the pass.
``analyze[m]`` is high from *P* to *D* of that pass. ``fail_seen``, ``found``
and ``solution`` are registered and reflect every fail event up to two cycles
before, so the controller reads them in cycle *D*.

``log_if.clear`` is high in *R* + 1 of a winning start, and ``pop`` in the
decision cycle of a ``LOG_POP`` write. ``count``, ``head`` and ``dropped`` are
registered. ``drop`` is high in the cycle at whose end ``dropped`` counts up.
