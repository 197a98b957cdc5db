Design review
=============

The architecture plan was reviewed before design work, by working concrete
cases through it. Each finding below names its failing case, its severity, the
fix that the specification adopted, and the test or run that covers it. Test
names are those of ``dv/tests/cases/top_tests.list`` (``top``), the unit
testbenches (``unit``) and ``scripts/galois_check.py`` (``galois``), all run by
``make test``.

First review of the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Deterministic mode reloaded the seed and ran W warm-up steps in the gap
       between patterns. Large build, N = 8, W = 4, SETTLE = 8, C = 2 needed
       about 26 gap cycles against N + SETTLE + C + 4, and W could not reach
       DECOMP_WIDTH / NUM_CHANNELS at 1 to 4 channels.
     - High
     - Warm-up of the next pattern overlaps settle and capture. A start whose
       warm-up does not fit, (W - 1)·N above SETTLE + C, is refused (CFG_ERROR
       bit 9). W ranges 0 to DECOMP_WIDTH.
     - ``top`` det_period: the period at N = 1 and N = 8 at the warm-up limit
       equals L·N + SETTLE + C + 4, and SETTLE = 1, C = 1, W = 4 at N = 1 is
       refused with bit 9 alone.
   * - DR2
     - The clock cycle in which a start from the TAP bridge is accepted varies
       by one between runs, so deterministic channel data landed one step off.
     - High
     - A deterministic session waits for a rising edge on ``chan_in[0]`` and
       then runs a schedule given cycle by cycle.
     - ``top`` det_session and det_abort: random delays before the sync event
       (including a pulse in B that must not count) and APB starts accepted at
       random cycles, every care bit and ``chan_out`` checked.
   * - DR3
     - A seed write refused when it would leave the entry zero broke
       word-by-word writes, and an entry that reset to zero stuck the PRPG.
     - High
     - Entries reset to distinct nonzero values, every write is accepted, and
       the start check refuses a zero entry in use.
     - ``top`` seed_table (small and large builds): either word order, zero
       entry within and beyond the seed count, reset values.
   * - DR4
     - Hold selection drawn from the ring made a chain's input nonlinear in the
       seed.
     - Medium
     - A separate hold-select register, reset at start and stepped per phase.
     - ``galois`` impulse-response map with low-toggle groups held and a
       superposition check on multi-bit seeds; ``unit`` pg_low_toggle.
   * - DR5
     - Three taps per row cannot give 2,048 distinct rows from 16 stages.
     - Medium
     - 3, 5 or 7 taps by a fixed rule, with an elaboration check.
     - ``galois`` distinct rows at PRPG_WIDTH 16 with 1,024 and 2,048 chains;
       ``make lint`` and ``make elab`` of the 2,048-chain, PRPG_WIDTH 16 build;
       ``unit`` pattern_w16 build.
   * - DR6
     - Shift length below the longest chain: after an abort and restart, S1
       unloaded state left by the aborted session.
     - High
     - Superseded: the start check refuses a shift length below
       LONGEST_CHAIN, so every cell is reloaded in S0 and no flush is needed.
     - ``top`` shift_length (refusal) and abort_restart on the build with
       LONGEST_CHAIN 300 below MAX_CHAIN_LENGTH 512, one domain not captured.
   * - DR7
     - The safety manager could not tell that its start was ignored, and a
       same-cycle APB start could run in its place.
     - Medium
     - One registered arbitration stage with ``sm_start`` first, LOCK refuses
       APB starts, every accepted or refused start clears or sets the result.
     - ``top`` start_busy, request_timing, sm_bad_config, lock.
   * - DR8
     - A 32-stage ring in the small build caps encoding near 92%.
     - High
     - The deterministic ring is DECOMP_WIDTH = 64 stages in both builds.
     - ``make encode-rate``: 98.6% to 99.2% of cubes encode in the small build
       at every measured shift length.
   * - DR9
     - At short shift lengths a fixed W gives more care bits than the ring
       can carry.
     - High
     - W chosen per shift length by a rule in the specification, and the
       deterministic phase shifter taps all DECOMP_WIDTH stages.
     - ``make encode-rate`` at L = 1, 2, 8, 16 and the full shift length in
       both builds; ``galois`` deterministic map from RTL impulse responses.

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - The safety manager pulses ``sm_start`` while an APB session runs. The
       start is ignored as busy, the APB session ends with pass, and the safety
       manager records a pass for a test that never ran.
     - High
     - An ``sm_start`` ignored as busy sets ``STATUS.SM_MISSED`` and the
       running session ends with fail on the ports; ``STATUS.SIG_MATCH``
       keeps the true compare.
     - ``top`` start_busy (``sm_start`` while busy, and arbitrated in cycle
       E - 1 and E).
   * - R2-2
     - Masked chain of 8 cells, L = 4: an X captured in cell 1 moves to cell 5,
       is never unloaded, and at the next capture reaches an unmasked chain
       through the CUT.
     - High
     - LONGEST_CHAIN parameter; a start with L below it is refused
       (CFG_ERROR bit 0).
     - ``top`` shift_length on the small build and on the build with
       LONGEST_CHAIN 300.
   * - R2-3
     - Rows {10, 20, 30} and {11, 21, 31} are distinct, but with no feedback
       tap in between one chain repeats the other a cycle later.
     - Medium
     - Rows come from distinct gap sets at spread offsets, so no row is a
       plain shift of another, and the tap count rule gives 7 taps in both
       builds.
     - ``galois`` separation check: no two chains closer than
       MAX_CHAIN_LENGTH shifts for all four polynomials of both builds.
   * - R2-4
     - scan_en gets SETTLE cycles to fall but a short fixed margin to rise, so
       far flops could still capture on the first shift pulse.
     - Medium
     - The margin from the rise to the next shift pulse is N + 3 cycles, which
       the overhead budget allows, and the integration constraint is stated:
       scan_en must reach every flop within min(SETTLE, N + 3) cycles.
     - ``top`` period (N = 1 and N = 8, both capture modes) and the timeline
       scoreboard of every test.

Review of the changed plan
--------------------------

The specification changed the plan (LONGEST_CHAIN in place of flush pulses, an
N + 3 margin, a missed ``sm_start`` failing the session, the phase-shifter
rule, the exact start and abort pipeline). These changes were reviewed the same
way before they were built into the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - LOCK set, session n passed. The safety manager pulses ``sm_start`` at
       R = 1000; the ports still show ``done`` and ``pass`` of run n until
       B = 1004, and a refused run n + 1 gives no new rise of ``done``.
     - High
     - A start that wins arbitration clears ``done``, ``pass``, ``fail``,
       ``CFG_ERROR`` and the session flags from R + 2, so a refused start
       raises ``done`` at B. The safety manager takes the first rise of
       ``done`` from R + 2, so a ``done`` of the session before, rising in
       R + 1, is never taken for its own.
     - ``top`` request_rules (STATUS and ports read at R + 1 to R + 4),
       sm_bad_config, sm_result_edge (``sm_start`` in E - 1); session checker
       ``a_result_cleared_at_win``.
   * - R3-2
     - An ``sm_start`` ignored in R + 2 set ``SM_MISSED``, which the flag clear
       at B then wiped, so the APB session passed on the safety manager's
       ports.
     - Medium
     - The flags clear at R + 2 with the result; every miss from R + 2 on
       counts against the session.
     - ``top`` request_rules (``sm_start`` arbitrated in R + 2).
   * - R3-3
     - Idle block, ``done`` and ``pass`` showing. A TAP abort and ``sm_start``
       arbitrated in one cycle: the abort does nothing but the start was
       dropped, leaving the stale pass.
     - Medium
     - An abort acts only on a busy block and never stops a start when idle.
     - ``top`` request_rules, request_timing.
   * - R3-4
     - W = 32 with 2,048 chains: two chains carry the same sequence one shift
       apart, because a row passing stage 0 picks up feedback taps; at
       W = 16 no table can keep 1,024 chains 256 shifts apart.
     - Medium
     - The specification no longer claims that distinct gap sets prevent
       shifted copies. The shipped builds are checked for every polynomial;
       the small-PRPG corners are listed as a known issue.
     - ``galois`` separation check (shipped builds).
   * - R3-5
     - The TAP bridge's setup cycle falls in reset; afterwards the block sees
       an access phase without a setup and never answers.
     - Medium
     - Integration rule: the APB master is reset with ``rst_n``.
     - Stated in the specification; no test.
   * - R3-6
     - The tap-count rule never picks 3 taps and the fan-out budget of about
       100 phase-shifter inputs per stage is stale (224 in the large build).
       Deterministic rows with 5 taps in the small build encoded only 63% to
       95% of cubes.
     - Low
     - Every row has 7 taps; the fan-out is stated in the design document.
     - ``make encode-rate``; ``galois`` rows.
   * - R3-7
     - After an abort, ``STATUS.BUSY`` fell in Q + 2 but ``ABORTED`` rose in
       Q + 3, so one read showed neither.
     - Low
     - ``ABORTED`` and ``IRQ_STATUS.ABORT`` are set from Q + 2; a read returns
       the value held during its decision cycle.
     - ``top`` request_rules (STATUS read at Q + 1 and Q + 2), irq_w1c.
   * - R3-8
     - A W1C of DONE in cycle E against the event "in E": the specification
       and the unit contract placed the event in different cycles.
     - Low
     - The race is defined by the setting edge: a W1C whose decision cycle is
       the cycle before the bit sets loses to the event.
     - ``top`` irq_w1c, request_rules.
   * - R3-9
     - The requests table said an abort "in the cycle before done would rise"
       acts, but an ``sm_abort`` at the port in E - 1 is arbitrated in E.
     - Low
     - The row now reads "arbitrated in cycle E - 1".
     - Wording only; session checker ``a_abort_no_done`` in every test.
   * - R3-10
     - An ``sm_start`` held high for two cycles set ``SM_MISSED`` on its second
       cycle and failed every in-field run.
     - Low
     - ``sm_start`` is taken on its rising edge.
     - ``top`` request_rules (``sm_start`` held high).
   * - R3-11
     - Both shipped builds set LONGEST_CHAIN equal to MAX_CHAIN_LENGTH, so
       their shift length has one legal value and short-L encoding runs
       cannot start on them.
     - Low
     - Encoding rates are measured in the reference model at each shift
       length; the demonstration CUT uses its own LONGEST_CHAIN.
     - ``make encode-rate``.

Review of the changed unit contracts
------------------------------------

The warm-up lead that the session controller now registers, the ``zero_guard``
flop and the seed copy's zero flag, the cycle in which a mask-table write
reaches the RAM, the edge-taken ``sm_start`` and ``sm_abort``, and the APB
setup guard were reviewed the same way. These cases were worked through
against the specification, and none failed:

* an abort of an LBIST start in each cycle from R + 1 to B + 1, followed by
  a deterministic start with another ``N`` arbitrated in Q + 2 or as soon
  after it as the APB port allows (``top`` det_abort_switch);
* an abort of a deterministic start in each cycle from R + 1 to B, then a
  whole deterministic session (``top`` det_abort_switch);
* a deterministic start right after an LBIST session with other ``SETTLE``,
  ``C``, ``N`` or ``W``, and a staging write in R + 1 (``top``
  det_abort_switch, det_lead_limits);
* ``W`` at its largest accepted value with ``N`` = 8 and ``SETTLE`` = 255,
  with one domain and with the longest window, where the lead is zero, and
  ``W`` = 0 at the longest window, where the lead reaches 400 of the 511 that
  its 9 bits hold (``top`` det_lead_limits on the small build and at shift
  length 1);
* the per-pattern period L·N + SETTLE + C + 4 with the registered lead, which
  is valid from B and first read no earlier than B + 5 (the same tests);
* LOCK, a reset in each cycle of a mask-table write, ``sm_abort`` held across
  a start and ``sm_start`` held across B (``top`` lock, reset_mask_wait,
  sm_abort_held, request_rules);
* a reset in each cycle of the lead pipeline, worked through on the RTL only
  (its flops reset to zero and refill from the shadow configuration within
  two cycles, long before the next start reaches B);
* a setup phase in the decision cycle and in each wait state of a
  mask-table access, worked through on the RTL only, because the APB checker
  asserts the master's protocol in every simulation.

The first run of det_abort_switch failed in the testbench, not in the design.
Its scoreboard expected idle outputs in Q + 2 when a new start was arbitrated
in that cycle, where the specification keeps the aborted session's schedule,
and it now predicts that cycle from the aborted session.

SRAM BIST engine
----------------

The plan of the SRAM BIST engine was reviewed in the same way before design
work, and its specification was reviewed again, by working concrete cases
through it, before the top-level tests ran. Test names below are those of
``dv/tests/cases/mbist_tests.list`` (``mbist``), the analyzer testbench
(``bira``) and the reference model's self-test (``model``), all run by ``make
test``.

Review of the plan
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MB1
     - A 64-bit memory under March C- with the four planned backgrounds: a
       state coupling fault that forces bit 2 to 1 while bit 0 holds 1 is
       never seen, because every background writes bits 0 and 2 alike.
     - Medium
     - Bit-index backgrounds, in which bit *i* of background *k* is bit *k* of
       *i*. A memory narrower than a background's index sees it as solid.
     - ``mbist`` intraword_coupling on the 64-bit and 39-bit memories of the
       multi3 build: every bit distance, state coupling missed with the solid
       background alone and detected with the bit-index backgrounds, as the
       model predicts.
   * - MB2
     - Two spare rows and one spare IO, one stuck-at cell, spare row 0 faulty:
       every analyzer succeeds with one spare, the chosen one maps to spare
       row 0, and the retest rejects a repairable memory.
     - Medium
     - A retest fail marks the serving spare as bad, and the memory gets
       another analysis with its good spares and another retest, for at most
       SR + SI + 1 rounds.
     - ``mbist`` spare_row_bad, spare_io_bad, spare_both_bad, spare_all_bad;
       ``bira`` random maps with faulty spares; ``model`` MB2 case.
   * - MB3
     - The repair outputs change twice while ``mem_test_en`` stays high, and a
       wrapper that samples them when it rises runs the retest unrepaired.
     - Medium
     - The outputs are synchronous levels that change only with no access in
       flight and apply two cycles later, and the controller leaves that gap.
     - The port checker's ``a_repair_quiet`` and ``a_repair_gap`` in every
       ``mbist`` run; the memory models apply repair inputs exactly two cycles
       late.
   * - MB4
     - A cell that cannot fall from 1, left at 1 by an aborted session, makes
       a restarted session differ from an uninterrupted one.
     - Medium
     - Results depend only on the configuration and the memories' contents at
       the start; the model carries contents through an abort.
     - ``mbist`` abort_pass, abort_pause, abort_gap, abort_switch,
       abort_retest, abort_round and abort_drain, each with a restart checked
       against the model; ``model`` MB4 case.
   * - MB5
     - Memories of 4,096 × 1 and 64 × 8 words in one parallel pass spanned
       32,768 addresses.
     - Medium
     - Each port keeps its own counters and geometry; an element takes its
       operations times the largest word count.
     - ``mbist`` mixed_geometry on the multi2, multi3 and SoC builds; the
       PASS_CYCLES line of every pass.
   * - MB6
     - Saturating fail counts broke logged plus dropped equals the sum of the
       fail counts.
     - Low
     - 32-bit fail counts.
     - The log checker's ``a_identity``, and the read-back of every ``mbist``
       session.
   * - MB7
     - Idling every memory output during ``rst_n`` contradicted the drain
       rule.
     - Low
     - ``rst_n`` ends test mode at once; the drain applies to an abort and a
       normal end.
     - ``mbist`` reset_mid and reset_drain.
   * - MB8
     - "The first 16 fail events" contradicted one event per cycle.
     - Low
     - The log keeps the first 16 events that it takes.
     - ``mbist`` log_full on the SoC and multi3 builds, with every memory
       failing in the same cycles.

Review of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - An APB abort and an ``sm_abort`` one cycle apart: the second is
       arbitrated while the first drains, so the access cut-off, the fail
       count and the cycle in which BUSY falls depend on the reading.
     - Medium
     - An abort arbitrated while an earlier abort drains does nothing.
     - ``mbist`` abort_meet: both orders one cycle apart, a second abort in
       the last drain cycle, and both in one cycle. The testbench predicts the
       ignored abort, because the model takes one abort per session.
   * - SR2
     - A memory repaired in round 0 left test mode with its old repair before
       the commit, and every repaired memory showed the old registers for one
       cycle after it, which a wrapper applying repair two cycles late would
       use for functional traffic.
     - Medium
     - A repair session keeps every selected memory in test mode until it
       ends, and the ports load the committed value in E - 1, so the pins show
       it from E.
     - ``mbist`` repair_parallel, repair_serial and the spare tests compare
       the repair pins in every cycle, E included.
   * - SR3
     - The port contract's drain rule did not except a reset by ``rst_n``.
     - Low
     - The contract states that ``rst_n`` ends test mode at once.
     - ``mbist`` reset_mid and reset_drain.
   * - SR4
     - The abort's hold of the repair outputs contradicted the
       ``repair_rst_n`` rule for memories outside test mode.
     - Low
     - The hold applies only to memories in test mode in Q + 2.
     - ``mbist`` abort_repair_reset and abort_end_repair_reset:
       ``repair_rst_n`` during and across the drain, with memories in and out
       of test mode, and with an abort in E - 1 of a repair session.
   * - SR5
     - A cell's idle time between elements follows the largest word count of
       the pass, so a retest over fewer memories can pass a spare with a
       retention fault that an in-field run over all memories finds.
     - Medium
     - None: the pass budget of the plan sets the word count per pass. It is
       listed in the known issues, and retention is tested with pause
       elements.
     - ``mbist`` retention (pause pair).
   * - SR6
     - An APB start that loses a tie to ``sm_start`` on an idle block: whether
       it sets START_IGNORED was unclear.
     - Low
     - Every ignored start sets it in R + 2.
     - ``mbist`` start_tie.
   * - SR7
     - The cycle in which ``repair_rst_n`` refuses a repair register access
       was not stated.
     - Low
     - Every refusal is judged in the decision cycle.
     - ``mbist`` repair_reset_mid and reset_access, which access the repair
       registers while ``repair_rst_n`` is low and in the first cycle after it,
       against the testbench's register mirror.
   * - SR8
     - The unit contract let a commit proceed under an abort arbitrated in
       E - 1.
     - Low
     - ``commit`` is low when an abort wins in that cycle.
     - ``mbist`` abort_drain, whose request cycle is drawn from E - MAX_RL - 5
       to E - 2.

Review of the changed specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fixes of the specification review, and the memory interface that the top
level copies into the shared buses, were reviewed once more in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SC1
     - An abort arbitrated in E - 2 or E - 1 of a repair session: the unit
       contracts did not stop the commit or the load of the committed value,
       and the abort rules both kept and dropped the committed value on the
       pins in E.
     - High
     - An abort keeps the committed value off the repair outputs and stops the
       commit, in the contracts and in the specification. The controller
       already dropped both, so only the documents changed.
     - ``mbist`` abort_drain, whose request cycle is drawn from E - MAX_RL - 5
       to E - 2, against the model's pins in every cycle.
   * - SC2
     - ``rst_n`` low only in P - 1 or E - 1: the contract let a repair load win
       over the reset, which would show a pass value to a memory in
       functional use, and the commit's fate under ``rst_n`` in E - 1 was not
       stated.
     - High
     - ``rst_n`` wins over a load, and ``rst_n`` in E - 1 cancels the commit.
       The port and the register file already did both, so only the documents
       changed.
     - ``mbist`` reset_mid and reset_drain place ``rst_n`` at random points;
       neither aims at P - 1 or E - 1.
   * - SC3
     - The repair-output exception in E named only the value that the commit
       writes, not the unchanged registers of a memory that the commit leaves
       alone.
     - Low
     - Both are named.
     - ``mbist`` spare_all_bad, which ends a memory unrepairable.
   * - SC4
     - A repair session with no read (``ALGO_LENGTH`` 1, ⇑(w0)) ends every
       memory clean, reports pass, and clears a fused repair by the commit.
     - Medium
     - A repair session with no read among its elements is refused
       (``CFG_ERROR`` bit 4).
     - ``mbist`` cfg_refused; ``model`` configuration check.

Port timing
-----------

The port constraints of both blocks were reviewed by working concrete paths
through them, with the routed large build at 256 chains and toy netlists in
OpenSTA, after a first layout with ports timed against a virtual clock of
fixed latency. The runs named below are the layout targets of
``syn/pnr.mk``, outside CI, and their figures are in the synthesis and layout
document.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT1
     - One SDC serves both corners, so the virtual clock's slow-corner latency
       (200 ps to 370 ps) also set the fast corner's capture. ``prdata[31]``
       of the large build at 256 chains launched at 182.2 ps and had to hold
       until 360 ps, and after eight hold buffers it still missed by 23.7 ps,
       where a far flop on the same tree clocks at about 190 ps.
     - High
     - Every port delay is taken from the propagated clock at one of the
       block's own register clock pins (``-reference_pin``), which differs per
       corner, with a 60 ps skew allowance on the side that makes each check
       harder.
     - The flow calls of ``make pnr-small`` and ``make pnr-mbist_small``:
       hold met at both corners on every output. ``make pnr-large_256`` with
       these constraints had not finished its detailed route (known issues).
   * - PT2
     - ``set_output_delay -min 10`` credits the path with 10 ps instead of
       charging the far flop's 10 ps hold, so every output's hold requirement
       was 20 ps (near) or 60 ps (far) short. At the slow corner a far
       output's real slack could be 60 ps below the reported one.
     - High
     - The minimum output delays are -10 ps and -30 ps, less the skew
       allowance.
     - The same runs.
   * - PT3
     - The virtual clock launched inputs at 200 ps at the fast corner, but the
       large build's tree reaches a flop at 175.2 ps there, so input hold was
       about 25 ps optimistic, and the figure came from an older layout that
       no target prints.
     - Medium
     - Fixed by PT1: no latency figure is left in the constraints.
     - The same runs.
   * - PT4
     - A 50 ps hold margin, set to cover PT1's miss, would have added buffers
       to thousands of flop inputs of the large build that sit between 50 ps
       and 55 ps of routed hold slack, for a model error rather than a routing
       effect.
     - Medium
     - With PT1 fixed the margin is 30 ps, ten above release 1.0's.
     - The same runs: 1,326 and 830 hold buffers after the clock tree and
       none after global route.
   * - PT5
     - The SRAM BIST constraints took the LBIST small build's latency, which
       a smaller block's shallower tree would not reach, so its outputs would
       have missed hold at the fast corner by more than the large build's.
     - High
     - The SRAM BIST constraints use the same reference-pin model.
     - ``make pnr-mbist_small``: hold +26.6 ps at ``BC`` on a ``prdata``
       output.
   * - PT6
     - ``cut_clk_en`` is captured by the CUT's clock gates, which sit near the
       root of the CUT's tree, so its setup at a gate can lose up to the
       whole insertion delay of the 60% budget.
     - Medium
     - The setup of ``cut_clk_en`` takes 360 ps of insertion delay in place of
       the skew allowance, and so does the setup of the streaming-scan
       network's ``shift_en`` and ``capture_en``, which drive the cores' clock
       gates.
     - Every layout times it. No run aims at the clock gate's own path,
       because the CUT is outside the block.
   * - PT7
     - ``rst_n`` and ``repair_rst_n`` are synchronous and timed as data, with
       no recovery or removal check. In the SRAM BIST SoC build the path from
       ``repair_rst_n`` through the APB refusal is the worst setup path in
       synthesis, and that build has no layout.
     - Medium
     - The synthesis document says that the resets are timed as data. The
       path is not changed, and the missing SoC layout is listed in the known
       issues.
     - ``make synth-mbist_soc`` only.
   * - PT8
     - ``make synth`` times the ports before the clock tree, so its port hold
       figures are not a judgement of the layout.
     - Low
     - The synthesis document says which figures ``make synth`` judges.
     - Document change only.
   * - PT9
     - The SRAM BIST output pattern ``repair_*`` also matched the input
       ``repair_rst_n``, and OpenSTA warned and ignored it.
     - Low
     - The outputs are named ``repair_row_*`` and ``repair_io_*``.
     - ``make synth-mbist_small`` reads the constraints without the warning.
   * - PT10
     - The constraints said that a virtual clock's network latency is dropped
       after the clock tree is built, which OpenSTA 3.1.0 does not do.
     - Low
     - The virtual clock is gone with PT1.
     - Document change only.
   * - PT11
     - Neither interface specification stated the clock arrival and budgets
       that the port constraints assume of the chip.
     - Medium
     - Both specifications have a Port timing section.
     - Document change only.

Streaming-scan network
----------------------

The plan of the streaming-scan network was reviewed before design work by
working a full session at ``BUS_WIDTH`` 8 with ``PACKET_BITS`` 10, 9 and 8 and
two hosts word by word, and its specification was reviewed again against the
requirements and the plan, without the RTL, before the top-level tests were
final. Test names below are those of ``dv/tests/cases/ssn_tests.list``
(``ssn``), the node testbench (``node``) and the reference model's self-test
(``model``), all run by ``make test``.

Review of the plan
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SN1
     - Four hosts, two repeater stages per hop, host latency 4: host 3 sees
       the bus 18 cycles after the input. An abort at *t* = 6 leaves the
       session's marker in the hop between hosts 0 and 1, a new start at *t*
       = 8 has every host waiting for a marker, and host 3 takes the old one
       and counts old words as packet 0.
     - High
     - After an abort the block stays busy for ``NETWORK_LATENCY`` cycles
       before it accepts a start, and the abort bound includes that drain.
     - ``ssn`` abort_sweep on the small, SoC and odd builds (the odd build
       has two repeater stages on every hop): an abort in every cycle of the
       first network latency after a start, an immediate restart against the
       model, and a start one cycle before the drain ends ignored and
       flagged. ``model`` SN1 case. Bound assertions a_drain_length and
       a_drain_no_start.
   * - SN2
     - ``BUS_WIDTH`` 8, ``PACKET_BITS`` 12, ``SHIFT_LENGTH`` 1,
       ``CAPTURE_PACKETS`` 4, slice [0, 8): the gap from a pattern's last
       shift to the next alternates 8, 7, 8 words, so a check at one slice
       position accepts a window of 8 cycles that a later pattern breaks.
     - Medium
     - The start check takes the worst alignment: (``CAPTURE_PACKETS`` + 1)
       · ``PACKET_BITS`` ≥ ``WINDOW`` · ``BUS_WIDTH``.
     - ``ssn`` window_boundary: accepted at equality and refused one packet
       below, and 40 patterns at full rate at equality with every window
       exactly ``WINDOW`` cycles. ``model`` SN2 case. Bound assertion
       a_shift_scan_en (no shift within ``SETTLE`` cycles of scan_en rising)
       in every run.
   * - SN3
     - One unload host, chain length 4, ``SHIFT_LENGTH`` 4: a run aborted
       after two shifts leaves [d1 d0 0 0], so after a restart sample 2 is d0
       where an uninterrupted run gives 0, and packet 3's out bit differs.
     - Medium
     - The out bits of shift packets 0 to ``SHIFT_LENGTH`` are zero and their
       expected and mask bits are ignored. Chains may be at most
       ``SHIFT_LENGTH`` long.
     - ``ssn`` restart_same: aborted in mid-load with the chains checked
       nonzero, in unload and compare mode with every mask bit set, then
       restarted. Out stream and results equal the model's uninterrupted run.
   * - SN4
     - ``rst_n`` falls in the access phase of a write: ``pready`` is high in
       that cycle, the master completes, and the reset wins at the edge, so
       the write is lost; ``ssn_out_valid`` is high in that cycle too.
     - Low
     - The reset takes hold at the first edge at which ``rst_n`` is low, and
       the specification states that a transfer completing in that cycle is
       lost.
     - ``ssn`` reset_apb and reset_mid, with an APB access and a bus word in
       the first cycle after the reset.
   * - SN5
     - ``PATTERNS`` 2\ :sup:`20` − 1 and ``SHIFT_LENGTH`` 4,096 on a dead core
       made exactly 2\ :sup:`32` failing compares, and a wrapping count read
       0 with ``fail`` set. Since SN3 the first load is not compared, so the
       case gives 2\ :sup:`32` − 4,096 compares, and ``PATTERNS`` 2\ :sup:`20`
       gives 2\ :sup:`32` (SS3).
     - Low
     - The count saturates at 2\ :sup:`32` − 1.
     - ``make formal-ssn_count``: from any count value, the count never
       decreases, steps by at most one and holds at its maximum, proved by
       k-induction, and the proof fails on a wrapping count planted in a
       copy. Bound assertions a_count_monotonic, a_count_step and
       a_count_saturates in every run. No simulation reaches the maximum.

Review of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SS1
     - The specification gave the SoC build a network latency of 17, and its
       own formula gives 1 + 4 · 4 + 2 = 19. A model written from the number
       and RTL written from the formula disagree on every output word, the
       drain and the abort bound.
     - Medium
     - 19, given once beside the formula.
     - ``ssn`` targets on the SoC build measures 19, and on the small, odd
       and wide builds 9, 19 and 6.
   * - SS2
     - SoC build, host 0 unloading slice [1008, 1024) of a 1,024-bit packet:
       host 0 finishes when its trailer's word leaves host 0, so ``done``
       rises 13 cycles before that word reaches ``ssn_out``. A receiver that
       stops at ``done`` loses the last responses.
     - Low
     - The specification states that the last changed word leaves
       ``ssn_out`` no later than *E* + ``NETWORK_LATENCY`` − 6 and that a
       receiver takes the out stream by its word count. ``done`` is
       unchanged.
     - Every ``ssn`` test compares each output word with the model in every
       cycle, after ``done`` too. No test measures the bound itself.
   * - SS3
     - The SN5 case no longer reaches the count's limit after SN3 (2\
       :sup:`32` − 4,096 counted compares).
     - Low
     - The SN5 row gives both figures.
     - ``make formal-ssn_count``, which starts from any count value.
   * - SS4
     - A CTRL write with ``START`` and ``ABORT`` on a busy block: the
       specification did not say whether the dropped start is flagged.
     - Low
     - It is ignored and flagged like any start on a busy block.
     - ``ssn`` start_busy, on an idle and a busy block.
   * - SS5
     - ``rst_n`` low in cycles 10 to 14: "the cycle after ``rst_n`` rises"
       could be 15 or 16, and input registration could move both ends.
     - Low
     - ``rst_n`` acts on the flops directly, and the first cycle with it high
       again is a normal cycle.
     - ``ssn`` reset_apb and reset_mid.
   * - SS6
     - "``scan_en`` rises one cycle after the last pulse" contradicted the
       cycle given, which is two after it, and the settle rule did not say
       whether the rise cycle counts.
     - Low
     - The window is given in cycles only, with an idle cycle after the last
       pulse, and ``shift_en`` is low in *r* to *r* + ``SETTLE`` − 1.
     - ``ssn`` window_boundary and the bound assertions a_window_start and
       a_scan_en_after_capture.
   * - SS7
     - ``FIRST_PATTERN`` and ``FIRST_SHIFT`` had no formula: sample 9 with
       ``S`` = 4 could read pattern 1 or 2 and shift 1, 9 or 10.
     - Low
     - floor(*k* / ``S``) − 1 and *k* mod ``S`` for sample *k*.
     - ``ssn`` broadcast_fault and all_fail read them back against the
       model after every session.

The review also worked through and found sound: the network latency of the
small build and of 16 hosts with two repeater stages on every hop (97), the
field widths at their largest legal values, the capture window at equality in
every alignment (about 20,000 random configurations in a script), the
insertion of out bits when one word holds the end of one slice and the start
of the next, the abort's cycles in every phase and the drain against markers
in flight, the restart rule, the requests that meet, and the overlap rule. It
did not check the port timing budgets or sessions with idle words inside a
slice.

Aborts of sessions that the safety manager claims
-------------------------------------------------

The safety manager sees only ``sm_start``, ``sm_abort``, ``done``, ``pass`` and
``fail``, and takes its result from the first rise of ``done`` in cycle *R* + 2
or later. In both the LBIST and SRAM BIST blocks an abort from APB could leave
an ``sm_start`` with no ``done`` at all: an APB session that missed an
``sm_start`` and was then aborted, an abort arbitrated together with the
``sm_start``, or software aborting a session that ``sm_start`` started. The
next software session's ``done`` with ``pass`` was then taken as the result of
a self-test that never ran. Both specifications now make an ``sm_start`` lost
to an abort, or arbitrated during the SRAM BIST engine's abort drain, set
``SM_MISSED``, and an abort that ends a session whose start came from
``sm_start`` or that has ``SM_MISSED`` set raises ``done`` and ``fail`` (LBIST
in *Q* + 2, SRAM BIST in *Q* + 3 + ``MAX_RL``). A reviewer who had no part in
the change worked these cases through the requirements, both plans and the
changed specifications by hand, without the RTL, and found the faults below.
Every other case worked held: aborts arbitrated in *R* + 1 to *R* + 3, *E* - 1
and *E*, ``sm_abort`` against APB aborts, ``LOCK``, a second ``sm_start``
while the first is unanswered, starts in *Q* + 2 and in and after the drain,
a second abort, the W1C of the interrupt bits, and the abort bound.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AC1
     - ``sm_start`` in cycle 100 starts a session, and ``rst_n`` is low in
       cycle 300. The reset ends the session with no result, and the next
       software session's ``pass`` is the first ``done`` after the request.
       The new sentence "every ``sm_start`` is answered by a ``done``"
       contradicted the Reset sections.
     - High
     - Both specifications make the exception plain: a reset ends a session
       with no result, so the safety manager must see ``rst_n`` and take a
       reset after its ``sm_start`` as a failed self-test. No pending claim is
       kept across ``rst_n``, which resets the whole block.
     - Specification change. The SRAM BIST testbench's safety-manager
       scoreboard drops an unanswered ``sm_start`` at ``rst_n`` as specified.
   * - AC2
     - LBIST: APB start with *R* = 10, ``sm_start`` ignored and ``SM_MISSED``
       set in 13, abort arbitrated in 13. Starting a session cleared the flags
       from *R* + 2, but STATUS, CFG_ERROR and Session end said "when a start
       is accepted or refused", which is *B* = 14. Read that way,
       ``SM_MISSED`` is gone in 14 and the abort has no claim.
     - Medium
     - Every LBIST sentence clears the flags, ``CFG_ERROR`` and the result
       from cycle *R* + 2 of a start that wins arbitration, as the block does
       and as the SRAM BIST specification already said.
     - ``top``: every run compares the flags and ``CFG_ERROR`` read by APB
       with the model's session control.
   * - AC3
     - LBIST: an ``sm_start`` session aborted in mid-shift. "The outputs
       follow the session schedule up to and including cycle *Q* + 2" kept
       ``done`` low in *Q* + 2, where the new bullet raised it.
     - Low
     - The sentence names the outputs that follow the schedule: ``scan_en``,
       ``cut_clk_en``, ``chain_si``, ``chan_out`` and ``bist_active``.
     - ``top`` sm_session_abort and sm_claim_random against the model in
       every cycle.
   * - AC4
     - LBIST: refused APB start with an abort arbitrated in *R* + 3, so *B* =
       *Q* + 2. Starting a session raises ``done`` and ``fail`` in *B* for a
       refusal, and the abort text no longer said that they stay low.
     - Low
     - The abort text says that ``done`` and ``fail`` rise in *B* only with a
       claim.
     - ``top`` cover_abort_refused, with an APB and an ``sm_start`` refusal.
   * - AC5
     - An ``sm_start`` session ended by ``sm_abort``: the architecture plan
       said that an abort leaves ``done``, ``pass`` and ``fail`` low.
     - Low
     - The interface specifications are the blocks' specifications and carry
       the new rule. No unit contract states the result of an abort.
     - Document change only.

The change itself is covered by ``top`` sm_missed_abort, sm_abort_tie,
sm_session_abort and sm_claim_random, ``mbist`` missed_abort,
abort_start_tie, drain_start, abort_sm_session and sm_random, each of which
failed on the blocks before the change, by the bound assertions
``a_abort_claim_done`` of both controllers' checkers, and by the proofs
``formal-session_start``, ``formal-abort_idle`` and ``formal-mbist_pins``.
