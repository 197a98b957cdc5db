Rancocas-LBIST design
=====================

The block is seven units under ``rlb_top``. The register file owns the APB port
and every software-visible register. The session controller owns the session
state and the result ports. The datapath units (pattern generator, chain
interface, capture sequencer, compactor and MISR) run the shift and capture
schedule that the session controller starts. Units talk only through the
SystemVerilog interfaces below. The top level has flat ports and no logic.

.. code-block:: text

    APB ──► rlb_regfile ──cfg_if (shadow, seed port)──────────► all units
              │    ▲ stat_if                 ▲ sig_if
              ▼    │                         │
    sm_start ─► rlb_session_ctrl ──ctl_if──► datapath units ──► done/pass/fail
    sm_abort                                 │
                                             │
    rlb_pattern_gen ──ps_data, hold──► rlb_chain_if ──► chain_si
          ▲ shift_adv ◄──────────────────┘  ▲   │
                                            │   └─ so_data ─► rlb_compactor ─► chan_out
    rlb_capture_seq ◄── shift_adv, last_adv ┘   chain_so          │ comp_if
      └─► scan_en, cut_clk_en                                     ▼
                                                               rlb_misr ─► sig_if

Unit interfaces
---------------

Signal names are those of the interface files in ``rtl/``. Cycle names follow
the interface specification: *R* is a start's request cycle, *B* = *R* + 4 the
first cycle with ``bist_active`` high, *Q* an abort's request cycle, *T* the
last pulse of a shift phase, *W* the first cycle of a capture window, and ``D``
the unload latency.

cfg_if
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``cfg``
     - regfile
     - shadow configuration, loaded at the end of a cycle with ``shadow_load``
       high, stable otherwise
   * - ``shadow_load``
     - session
     - high in the arbitration cycle *R* + 1 of a start that wins
   * - ``seed_index``, ``seed_data``
     - pattern, regfile
     - ``seed_data`` in cycle *y* + 1 is the live entry ``seed_index`` of cycle
       *y*
   * - ``seed_nonzero``
     - regfile
     - combinational from the live table, bit *e* set when the low
       ``PRPG_WIDTH`` bits of entry *e* are nonzero

stat_if
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``apb_start``, ``apb_abort``
     - regfile
     - one-cycle pulse in the cycle after the decision cycle of an accepted
       ``CTRL`` write
   * - ``busy``, ``done``, ``pass``, ``fail``, ``flags``, ``cfg_error``
     - session
     - flop outputs, equal to what ``STATUS``, ``CFG_ERROR`` and the ports show
       in the same cycle
   * - ``events``
     - session
     - one-cycle pulses in the cycle before the matching change is visible, so
       that ``IRQ_STATUS`` sets in the same cycle as the change

ctl_if
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``start``
     - session
     - pulse in *B* - 1; every datapath unit starts its session state at the end
       of that cycle (``scan_en`` all high, MISR and ``chan_out`` zero,
       hold-select register at its initial value)
   * - ``clear``
     - session
     - pulse in *Q* + 2 of an abort; every datapath unit is idle from the next
       cycle. No other command is issued in its cycle (``start``,
       ``shift_go``, ``seed_load``, ``pattern_step``, ``unload_en`` and
       ``capture_arm`` are low), and the session checker asserts this. The
       hold-select register ignores ``clear``, because every ``start`` sets it
       again
   * - ``shift_go``, ``unload_en``
     - session
     - ``shift_go`` in cycle *x* starts a shift phase whose first
       ``shift_adv`` is in *x* + 1; ``unload_en`` in cycle *x* marks the
       phase's unload for compaction
   * - ``capture_arm``
     - session
     - level, valid from ``shift_go`` to the end of the phase; sampled by the
       capture sequencer with ``last_adv``
   * - ``shift_ready``
     - capture
     - pulse ``N`` cycles after ``scan_en`` rises (cycle *B* + ``N`` at the
       start, *W* + ``C`` + ``N`` after a window); the session answers with
       ``shift_go`` in the next cycle
   * - ``seed_load``, ``seed_index``
     - session
     - load the PRPG from the entry; ``ps_data`` shows the new state from
       three cycles later at the latest. Issued with ``start`` and in the cycle
       after ``last_adv``
   * - ``pattern_step``
     - session
     - step the hold-select register at the end of the cycle; issued in the
       cycle after ``last_adv``
   * - ``warmup_lead``
     - session
     - the lead ``SETTLE + C + N - W·N`` of the shadow configuration
       (``WARMUP_LEAD_WIDTH`` bits), from a flop; valid from *B* and stable to
       the end of the session. The pattern generator reads it only in
       deterministic mode, with the last ``shift_adv`` of a phase with
       ``capture_arm`` (cycle *T*\ :sub:`p` - 1, no earlier than *B* + 5)
   * - ``zero_guard``
     - pattern
     - flop, one-cycle pulse in the cycle after the cycle whose closing edge
       loaded the fixed nonzero state in place of an all-zero ring

scan_if
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``shift_adv``
     - chain
     - high in cycle *t* - 1 for a shift pulse in cycle *t*
   * - ``first_adv``, ``last_adv``
     - chain
     - high with the first and the last ``shift_adv`` of a phase
   * - ``ps_data``
     - pattern
     - weighted phase-shifter bits for the next pulse, valid whenever
       ``shift_adv`` is high; after a ``shift_adv`` the PRPG steps and
       ``ps_data`` shows the next bits in the following cycle
   * - ``hold``
     - pattern
     - hold flag per group for the current phase, stable from the first
       ``shift_adv`` to the last
   * - ``so_data``, ``so_valid``
     - chain
     - ``so_data`` in cycle *t* + 1 is ``chain_so`` sampled at the end of
       *t*; ``so_valid`` is high in *t* + 1 for a pulse in *t* of a phase with
       ``unload_en``

comp_if and sig_if
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``comp.data``, ``comp.valid``
     - compactor
     - channel bits of the pulse in cycle *t*, in cycle *t* + ``D`` - 1; the
       MISR steps and ``chan_out`` loads at the end of that cycle
   * - ``sig.signature``
     - MISR
     - the MISR register
   * - ``sig.match``
     - MISR
     - registered comparison of ``signature`` with the golden signature, one
       cycle behind ``signature``

The session controller raises ``done`` in *E* = *T*\ :sub:`P` + ``D`` + 2: the
final MISR value is visible in *T*\ :sub:`P` + ``D``, ``match`` in the next
cycle, and the result flops load at the end of that cycle.

Deterministic mode
------------------

Deterministic mode reuses the LBIST datapath. The pattern generator runs the
full ``DECOMP_WIDTH``-stage ring with injectors on a step schedule of its own,
and the chain interface, capture sequencer, compactor and MISR see the same
strobes as in an LBIST session. The session controller only changes where S0
starts and when the next seed entry is fetched.

Ring generator
~~~~~~~~~~~~~~

The ring register ``ring`` has ``DECOMP_WIDTH`` stages. In LBIST mode the stages
at and above ``PRPG_WIDTH`` are held at zero, the feedback is
``poly(PRPG_WIDTH, PRPG_POLY)`` and the top bit is stage ``PRPG_WIDTH - 1``. In
deterministic mode every stage shifts, the feedback is
``poly(DECOMP_WIDTH, PRPG_POLY)`` and the top bit is stage
``DECOMP_WIDTH - 1``. The mode, the feedback mask and the step counts are
copied from the shadow configuration into local flops every cycle, so a
session's values are in place four cycles before its first step.

One ring step is

.. code-block:: text

    next[j] = (ring[j-1] XOR (feedback[j] AND top)) XOR inject[j]

with the zero guard after it. ``inject[j]`` is the XOR of the registered
channel bits whose injector stage is *j* (more than one channel shares a stage
only when ``2·NUM_CHANNELS`` exceeds ``DECOMP_WIDTH``). Every path from a ring
flop to the next state therefore has two XOR levels.

``chan_in`` is registered in ``chan_q`` every cycle, and ``chan_q[0]`` is
registered once more for the sync edge. Both are reset.

The deterministic phase shifter uses data row 2\ *i* of the table built over
``DECOMP_WIDTH`` stages. Where ``PRPG_WIDTH`` equals ``DECOMP_WIDTH`` this is
the LBIST data row, so the LBIST trees are shared and no mode mux is built.
Weighting codes and hold flags are forced to zero in deterministic mode.

Step schedule
~~~~~~~~~~~~~

The ring steps in the cycle after each channel sample. With ``F``\ :sub:`p` the
first pulse of S\ *p*, step *n* of pattern *p* ends cycle
``F_p + (n - W - 1)·N - 3``, and the registered phase-shifter bits of step
``W + 1 + k`` are in ``ps_data`` from cycle ``F_p + k·N - 1``, the cycle of
``shift_adv`` for pulse *k*.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``sync_event`` (``chan_q[0]`` high, previous low, armed from *B* + 2)
     - *Y* + 1
   * - ring loaded from the pattern seed copy (end of cycle), pattern 0
     - *Y* + 1
   * - ``det_step`` of step *n* (ring updates at the end of the cycle)
     - ``F_p + (n - W - 1)·N - 3``
   * - ``ps_data`` loads the bits of the step (end of cycle)
     - one cycle after ``det_step``
   * - ``sync_ready`` to the session controller, pattern 0 only
     - *F*\ :sub:`0` - 3, with ``det_step`` of step ``W + 1``
   * - ``shift_go`` of S0
     - *F*\ :sub:`0` - 2
   * - ``shift_adv`` with ``last_adv`` and ``capture_arm``: lead counter loaded
     - *T*\ :sub:`p` - 1
   * - ring loaded from the pattern seed copy (end of cycle), pattern *p* + 1
     - *T*\ :sub:`p`
   * - first warm-up step of pattern *p* + 1
     - *T*\ :sub:`p` + ``SETTLE + C + N + 1 - W·N``

A step train is W + L strobes, ``N`` cycles apart, started by ``train_go``.
``train_go`` comes from the sync edge after ``N - 1`` cycles (in the edge cycle
itself at ``N`` = 1) and from the lead counter for every later pattern. The
lead ``SETTLE + C + N - W·N`` comes registered from the session controller
over ``ctl.warmup_lead`` (see Session controller below), so the pattern
generator holds no copy of the capture-window and warm-up arithmetic. It is
never negative in a running session because the start check refuses such a
configuration.

The last step of pattern *p* ends cycle *T*\ :sub:`p` - 3 and the first step of
pattern *p* + 1 ends no earlier than *T*\ :sub:`p` + 1, so a reload never meets
a step. The ring after SP is not reloaded because ``capture_arm`` is low in the
last phase, so no spurious zero-guard event can follow the session.

Seed copy
~~~~~~~~~

Deterministic mode reloads the ring from ``pattern_seed``, a
``DECOMP_WIDTH``-bit copy of the current entry, so the reload in the gap needs
no table read. The copy and a registered zero flag load from ``seed_data`` one
cycle after every ``seed_load`` of a deterministic session.

Session controller
~~~~~~~~~~~~~~~~~~

The session controller follows the chain interface's ``shift_adv`` and
``last_adv`` through the ``session`` modport of ``scan_if`` instead of counting
pulses itself, so the pulse schedule exists once. ``last_advance`` is
``shift_adv`` and ``last_adv`` while the session's own phase flag is set, which
masks a strobe that the chain interface still issues in *Q* + 2 of an abort.

In deterministic mode S0 is issued from ``sync_ready`` instead of the capture
sequencer's ``shift_ready`` at *B* + ``N``, which is ignored. Every later phase
is issued from ``shift_ready``.

The interval and seed-entry bookkeeping for pattern *p* + 1 is done in the cycle
that issues phase *p*. LBIST loads the entry in the cycle after ``last_adv`` as
before. Deterministic mode issues ``seed_load`` with ``shift_go`` (cycle
*F*\ :sub:`p` - 2) when the entry changes, so the seed copy holds the entry of
pattern *p* + 1 from *F*\ :sub:`p` and the reload at the end of *T*\ :sub:`p`
uses it even at ``L`` = 1.

The start check in *R* + 2 adds bits 7 to 9 and the full-width seed rule.
``C`` comes from the package function ``capture_length``, and bit 9 is
evaluated as ``W > DECOMP_WIDTH`` or ``W·N > SETTLE + C + N``, which equals
the rule on ``(W - 1)·N`` without a subtraction that could go below zero.
Bit 9 applies only with ``MODE`` = 1.

The same two sums give the pattern generator its lead to the first warm-up
step, so the window and warm-up arithmetic is built once. ``warmup_span_q`` and
``gap_span_q`` register ``W·N`` and ``SETTLE + C + N`` from the check's nets,
and ``warmup_lead_q`` registers their difference one cycle later. The
subtraction therefore runs between flops, and nothing follows the check's
comparison on the check path. The shadow configuration is stable from *R* + 2
to the end of the session, so the lead needs no enable:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Lead pipeline
   * - *R* + 1
     - ``shadow_load``; the shadow configuration loads at the end of the cycle
   * - *R* + 2
     - start check; ``warmup_span_q`` and ``gap_span_q`` load at the end of
       the cycle
   * - *R* + 3
     - ``warmup_lead_q`` loads at the end of the cycle
   * - *R* + 4 = *B*
     - ``ctl.warmup_lead`` valid
   * - *T*\ :sub:`0` - 1, at least *B* + 5
     - first read by the pattern generator: the last ``shift_adv`` of S0, with
       *Y* at least *B* + 1 and *F*\ :sub:`0` = *Y* + (``W`` + 1)·\ ``N`` + 4
       at least *B* + 6

The lead is thus valid at least five cycles before its first use, and is read
again at every later *T*\ :sub:`p` - 1 of the same session.

Interface changes
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``ctl.sync_ready``
     - pattern
     - pulse in *F*\ :sub:`0` - 3 of a deterministic session; the session
       answers with ``shift_go`` in the next cycle
   * - ``ctl.capture_arm``
     - session
     - now also read by the pattern generator, with ``last_adv``
   * - ``ctl.warmup_lead``
     - session
     - lead to the first warm-up step of the next pattern, loaded into the
       pattern generator's lead counter with the last ``shift_adv`` of an armed
       phase
   * - ``ctl.seed_load``
     - session
     - in deterministic mode also issued with ``shift_go`` when the next
       pattern's entry differs; loads only the seed copy, the ring is reloaded
       per pattern
   * - ``scan.shift_adv``, ``scan.last_adv``
     - chain
     - also read by the session controller (``session`` modport)
   * - ``cfg.seed_nonzero_full``
     - regfile
     - read by the start check in deterministic mode

Masking and the mask table
--------------------------

The compactor owns the mask table, the active mask register and the gating in
front of its XOR trees. The register file decodes the ``MASK`` window and hands
each access to the compactor over ``mask_if``. The table sits behind the
single-port wrapper ``rlb_ram_sp``, and the session reads it once per pattern.

Response path
~~~~~~~~~~~~~

The unload data passes these stages. Cycle *t* is a shift pulse of a phase
with ``unload_en``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - *t* + 1
     - ``so_data`` (chain interface flop), ANDed with the inverted active mask,
       into the first tree stage
   * - *t* + 1 + ``TREE_STAGES`` - 1
     - ``comp.data`` and ``comp.valid``, the compactor flops
   * - *t* + ``D``
     - ``chan_out`` and the MISR show the pulse

A masked chain is gated right after its input flop, so no bit of it reaches a
tree, the compactor flops, ``chan_out`` or the MISR.

Mask selection
~~~~~~~~~~~~~~

Two counters replace the division in ``m(p) = (p / MI) mod MC``. At
``ctl.start`` the interval counter loads ``MI`` and the entry counter clears.
Every ``ctl.pattern_step`` with ``MASK_EN`` set reads the entry counter's
entry. The interval counter then counts down, and when it was at one it
reloads ``MI`` and the entry counter steps, wrapping from ``MC`` - 1 to 0.
``ctl.clear`` cancels a read in its cycle. ``ctl.start`` and ``ctl.clear``
clear the active mask, so with ``MASK_EN`` clear it stays all zeros.

``pattern_step`` comes in cycle *x* = *T*\ :sub:`p`, the cycle after the last
``shift_adv`` of S\ *p*. The read then runs as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *x*
     - RAM read of entry ``m(p)``; this read wins over a register access
   * - *x* + 1
     - RAM data; last ``so_valid`` of S\ *p*, still with the old mask
   * - *x* + 2
     - the active mask holds ``m(p)``
   * - *x* + ``SETTLE`` + ``C`` + ``N`` + 5, at least *x* + 8
     - first ``so_valid`` of S(\ *p* + 1)

The read after SP fetches an entry that no unload uses. The strobe that loads
the active mask is a flop per 64 chains, and the copies carry ``keep`` so that
synthesis does not merge them into one net of up to 2,048 loads.

RAM wrapper
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Contract
   * - ``request``, ``write``
     - in
     - one access in a cycle with ``request`` high
   * - ``address``
     - in
     - word address, below ``DEPTH``
   * - ``write_data``
     - in
     - the whole word, written at the end of the cycle
   * - ``read_data``
     - out
     - the word read, valid only in the cycle after a read

An array of at most 4,096 bits is built from flops. A larger one uses
``ceil(WIDTH / 256)`` ``fakeram7_64x256`` macros side by side, and elaboration
stops when ``DEPTH`` exceeds 64. The macros have no write mask, so every write
is a whole word. Lint, simulation and the Yosys elaboration check read the
behavioural model listed in ``rtl/rlb_sim_models.f``. The model lets the
elaboration check see that every macro output is driven and every input
connected, which a blackbox would not show. Synthesis reads the platform macro
instead.

Mask-table port
~~~~~~~~~~~~~~~

*d* is the decision cycle of an access to the ``MASK`` window.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``req``
     - regfile
     - flop, high from *d* + 1 through the cycle of ``ack``, low after it
   * - ``write``, ``entry``, ``word``, ``wdata``, ``strb``
     - regfile
     - flops, stable while ``req`` is high
   * - ``ack``
     - compactor
     - one cycle, decoded from the access state flop; *d* + 3 without a
       session read in the way, *d* + 4 with one
   * - ``rdata``
     - compactor
     - flop, the addressed word of a read, valid with ``ack``

The compactor reads the entry in a cycle without a session read. A read then
answers in the next cycle. A write merges the strobed bytes of ``wdata`` into
the word just read and writes the whole RAM word back (the 256-bit macro words
in the large build). Should a session read take the write cycle, the compactor
reads the word again. This cannot happen with writes refused while busy,
because the first session read comes at least six cycles after the last
accepted write. Register bits at or above ``NUM_CHAINS`` read zero and ignore
writes.

The register file raises ``pready`` in the cycle after ``ack``, so a mask
access has four wait states, or five when a session read takes its first RAM
cycle. A write refused for ``LOCK`` or busy, and an address outside the
implemented entries and words, complete with one wait state and ``pslverr``.
Every other register keeps its single wait state.

A write accepted in cycle *R* + 1 of a start reaches the RAM in *R* + 3,
inside the busy window. The session reads the table no earlier than
*T*\ :sub:`0` (at least *R* + 8), so that session uses the written value.

Seed flags
~~~~~~~~~~

The register file drives ``cfg.seed_nonzero_full`` next to ``seed_nonzero``.
Bit *e* is set when any of the ``DECOMP_WIDTH`` bits of seed entry *e* is one.
Both are combinational from the live table.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Label
     - Checker
     - Property
   * - ``a_masked_gated``
     - compactor
     - no tree input is set for a chain whose active-mask bit is set
   * - ``a_masked_parity``
     - compactor
     - the compactor flops equal the parity of the unmasked chains of each
       channel, ``TREE_STAGES`` cycles after ``so_valid``
   * - ``a_mask_off``, ``a_mask_stable``
     - compactor
     - no mask during an unload with ``MASK_EN`` clear, and no mask change
       during an unload
   * - ``a_table_read``, ``a_mask_load``
     - compactor
     - ``pattern_step`` reads the table, and the data reaches the active mask
       two cycles later
   * - ``a_ack_bound``, ``a_ack_once``
     - compactor
     - ``ack`` comes 2 to 4 cycles after ``req`` rises, once per request
   * - ``a_write_after_read``, ``a_session_first``
     - compactor
     - a RAM write follows the read of its word, and never takes a session
       read's cycle
   * - ``s_mask_wait_bound``, ``r_mask_accepted``
     - APB
     - a served mask access completes with 4 to 8 wait states and no error
   * - ``r_mask_write_idle``
     - APB
     - a mask write goes to the compactor only when the block was idle and
       unlocked in its decision cycle
   * - ``r_mask_request_held``, ``r_mask_request_drops``
     - APB
     - the request holds until ``ack`` and drops after it

Signature history
-----------------

The session controller decides when a snapshot is taken and counts the entries.
The register file holds the table in the one-read one-write wrapper
``rlb_ram_1r1w`` and writes ``sig.signature`` into it on the controller's
strobe. ``HIST_COUNT`` and ``STATUS.HIST_FULL`` are session state, so they are
cleared with the other session flags when a start wins arbitration.

Snapshot schedule
~~~~~~~~~~~~~~~~~

During shift phase S\ *j* the controller's phase index is *j*, and S\ *j*
unloads the response to pattern *p* = *j* - 1. The snapshot of pattern *p* is
due when *p* + 1 is a multiple of 2\ :sup:`K`, which is the case exactly when
the phase index ANDed with the mask 2\ :sup:`K` - 1 is zero. The mask is a
flop per index bit (bit *b* set when *b* < ``K``), loaded every cycle from the
shadow ``K``, so no shifter or divider sits on the decision path. For ``K`` of
25 or more the mask covers the whole index and no snapshot is ever due.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *T*\ :sub:`j` - 1
     - last ``shift_adv`` of S\ *j* (``last_advance``) with ``unload_en``,
       ``HIST_EN`` and a zero masked index: the snapshot enters a delay line
       of ``D`` + 1 flops
   * - *T*\ :sub:`j` + ``D``
     - ``stat.snapshot`` is high. The table writes ``sig.signature`` into entry
       ``HIST_COUNT`` and ``HIST_COUNT`` counts up at the end of the cycle. For
       entry 63 the ``HIST_FULL`` event is raised in this cycle
   * - *T*\ :sub:`j` + ``D`` + 1
     - the new ``HIST_COUNT``, ``STATUS.HIST_FULL`` and
       ``IRQ_STATUS.HIST_FULL`` are visible

A snapshot is only entered into the delay line while ``HIST_COUNT`` is below
64, so ``stat.snapshot`` is a plain flop that drives the table's write enable.
The count is final when the next snapshot enters, because the pattern period is
at least seven cycles and the delay line is at most five.

An abort clears the delay line in its arbitration cycle *Q* + 1. A snapshot of
cycle *Q* + 1 or earlier is written, and one of *Q* + 2 or later is dropped, so
``HIST_COUNT`` and the table follow the session schedule as seen up to cycle
*Q* + 2 and do not change from *Q* + 3. A start arbitrated in *Q* + 2 therefore
never meets a snapshot.

.. list-table:: Signals added to ``stat_if``
   :header-rows: 1

   * - Signal
     - Driver
     - Contract
   * - ``snapshot``
     - session
     - flop, high in cycle *T*\ :sub:`p+1` + ``D`` of a due snapshot while
       ``HIST_COUNT`` is below 64; the table is written at the end of the
       cycle
   * - ``hist_count``
     - session
     - flop, ``HIST_COUNT``; the entry written by ``snapshot``

RAM wrapper
~~~~~~~~~~~

.. list-table:: ``rlb_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Contract
   * - ``write``, ``write_address``, ``write_data``
     - in
     - the word is written at the end of a cycle with ``write`` high
   * - ``read_address``
     - in
     - any word, every cycle
   * - ``read_data``
     - out
     - combinational, the word as held during the cycle, so a read that meets
       a write of the same word returns the old contents

The wrapper builds the array from flops and stops elaboration above 4,096
bits, because no platform macro has a combinational read port. The history
table is 64 by ``MISR_WIDTH`` bits, at most 4,096.

Read path
~~~~~~~~~

A ``HIST_LO`` or ``HIST_HI`` read has the single wait state of every other
register. The table is read in the decision cycle through a 64-to-1 mux and
loaded into ``rdata_q`` at its end, which gives the read-first outcome the
specification asks for. The mux is addressed by ``hist_index_q``, its own copy
of the entry index captured at setup with ``addr_q`` and marked ``keep``, so
its select fan-out (up to 2,048 mux inputs) does not load the ``addr_q`` flops
of the register decode. The history data is not registered before
``rdata_q``: the decision cycle is the only cycle in which a registered address
exists before the completion cycle, and ``prdata`` must come straight from a
flop, so a registered table read would cost a second wait state.

The depth of the read path was compared with Yosys (``synth -flatten``, then
``abc`` to two-input gates and ``ltp -noff``) on the register file alone, before
and after the history was added.

.. list-table::
   :header-rows: 1

   * - ``MISR_WIDTH``
     - Longest path into ``rdata_q`` before
     - After
     - Longest path from a table flop
   * - 32
     - 18
     - 17
     - 16
   * - 64
     - 17
     - 17
     - 17

The figures are logic levels, not timing. They do not include the buffer
trees that the placement adds, and no layout of the history was run.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Label
     - Checker
     - Property
   * - ``a_snapshot_cycle``
     - session
     - ``snapshot`` is high exactly in the cycles that a schedule built from
       the checker's own count of unload phases and a modulo 2\ :sup:`K`
       test gives: *T*\ :sub:`p+1` + ``D``, first 64 only, none after an
       abort's *Q* + 1
   * - ``a_hist_count_limit``, ``a_hist_count_hold``, ``a_hist_count_step``,
       ``a_hist_count_clear``
     - session
     - ``HIST_COUNT`` never exceeds 64, steps by one with a snapshot, holds
       otherwise and clears after a start wins
   * - ``a_no_snapshot_after_full``, ``a_hist_full_flag``,
       ``a_hist_full_event``, ``a_snapshot_not_at_start``
     - session
     - no snapshot once full, ``HIST_FULL`` equals a count of 64, the event
       comes with the write of entry 63, and no snapshot meets a winning start
   * - ``r_hist_read_first``
     - APB
     - a read of a written entry returns the checker's copy as held in the
       decision cycle
   * - ``r_hist_hi_zero``, ``r_hist_count_read``, ``r_snapshot_in_table``
     - APB
     - ``HIST_HI`` reads zero for a MISR of 32 bits or less, ``HIST_COUNT``
       reads the count of the decision cycle, and a snapshot writes below
       entry 64
