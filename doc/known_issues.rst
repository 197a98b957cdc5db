Known issues
============

Each line is a target not yet met or measured, a test that fails, or a weakness
found by a probe or by reasoning. Every feature of the specification is built.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Size of the large build
     - ``make synth-large`` maps the large build to 66,287 cells, above the
       plan's estimate of 30,000 to 40,000. The signature history and the
       chain interface flops account for most of the difference, so the
       layout target takes the large build at 256 chains.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Item
     - Description
     - Corruption or hang
   * - X inside one capture window
     - An X captured on a masked chain can reach an unmasked chain through the
       CUT within a window of two or more pulses, or of staggered domains.
       The specification (Masking) makes the masks of such patterns cover
       every chain that can capture an X in the window. ``top`` mask_x uses
       one simultaneous pulse.
     - A rule for the pattern set. The block's state stays intact and
       the session ends with a fail.

   * - Phase-shifter separation at small PRPG widths
     - The shipped builds have no two chains within MAX_CHAIN_LENGTH shifts of
       each other for any polynomial. At PRPG_WIDTH 32 with 2,048 chains some
       chains repeat each other one shift apart, and at PRPG_WIDTH 16 no table
       can keep 1,024 chains 256 shifts apart. Those corners are not checked.
     - Lowers LBIST coverage in unshipped corner builds. Every load
       still follows the specified map.

   * - APB access across a reset
     - An access whose setup cycle falls in reset is never completed, and the
       specification requires the APB master to be reset with ``rst_n``.
       ``top`` reset_apb_edge shows the setup of a write, of ``CTRL.START``
       and of a read in the last cycle of a reset, and follows it with an
       idle master, the same setup again or another setup in the first cycle
       after the reset. No test drives the access phase of a setup made in
       reset, because only a master that breaks that rule would do so.
     - Nothing is written and the block stays responsive. Only a
       master that is not reset with ``rst_n``, against the
       specification, would wait.

   * - Four-state masking check
     - Icarus Verilog cannot compile interface ports, so ``icarus-test`` runs on
       the design as Yosys elaborates it (proc and flatten only), not on the
       RTL source.
     - A limit of the check, not of the block.

   * - Deterministic linear map check
     - ``galois`` takes the deterministic map from builds with LONGEST_CHAIN 12
       (small) and 8 (large), not from the full shift lengths.
     - A limit of the check.

   * - Sizes of the formal proofs
     - The response proofs run at 16 to 130 chains, ``MISR_WIDTH`` 16 and two
       mask entries, and the ring proof at 16 chains. Larger sizes are checked
       by the simulation assertions only.
     - A limit of the proofs.

   * - Gate-level checks
     - ``make gate-test`` runs one test and one seed on the small build and on
       the large build at 256 chains, with zero-delay cell models and, in
       Verilator, a plain flop model in place of the platform's. The large
       build at full size has not been simulated at gate level.
     - A limit of the check.

   * - Mutants m05 and m06
     - Waived, not proved. The shadow configuration (m05) is an output of the
       register file, so a unit-level equivalence proof fails by construction,
       and a whole-block proof was undecided after 900 s. The unit-level proof
       of m06 passed before the signature history was added to the session
       controller and is undecided after 300 s since.
     - A limit of the tests. Both replace reset values that are
       overwritten before they are read.

   * - APB protocol violations
     - No CI test drives a master that breaks the APB protocol, because the
       APB checker asserts the master's protocol in every simulation. The
       block ignores a setup cycle in the decision cycle of an access or in a
       wait state of a mask-table access (interface specification, APB port).
       A four-state probe at 32 and 64 chains checked this once: before the
       change such a setup phase made the pending mask-table access read an
       out-of-range word (X) or write another entry with the new transfer's
       data, and after it the open access completed as addressed.
     - Fixed in the block. The gap is in the tests only.

   * - Demonstration CUT and its fault model
     - The CUT maps to 6,025 gates, above the planned 5,000. The fault list
       leaves out clock nets, the scan path and the wrapper cells, and MISR
       aliasing is not modelled. kyupy 0.0.5 mis-schedules nets that nothing
       reads, so ``scripts/faultsim.py`` removes them before simulation.
     - Concerns the demonstration CUT and its fault simulation, not
       the block.

   * - Zero guard on a load at the top level
     - A zero seed in use is refused by the start check, so the top-level tests
       fire the guard only on ring steps. The cycle in which
       ``STATUS.ZERO_GUARD`` sets is not specified, and the testbench checks it
       from cycle *E* on.
     - A gap in the specification and the tests. ``make formal-
       ring_nonzero`` proves that the ring never reaches zero.

   * - Chain lengths in the reference model
     - The reference model holds no chain-length or domain table. ``top``
       plan_chain_lengths copies the generic CUT model's length rule and checks
       pad bits and the bits held by uncaptured domains. The captured
       responses are not predicted, and the signature is computed from the
       observed ``chain_so``.
     - A limit of the model.

   * - Start arbitration in the top-level scoreboard
     - Two deliberate faults, each planted in a copy of the RTL, once passed
       their top-level tests and were caught only by the bound assertions:
       an APB start that wins while the block is busy (``top`` start_busy)
       and a second ``ctl.start`` pulse in cycle *B* (``top`` abort_restart).
       start_busy now places APB starts in the first, an early, a late and
       the last busy cycle, with every interrupt enabled, the history taking
       every pattern and the golden changed in staging after *R*, and checks
       ``SM_SESSION``, ``SM_MISSED``, ``HIST_COUNT``, the cycle of ``done``
       and the result. abort_restart now also aborts in *R* + 1 to *R* + 4
       from either source, so that the clear meets *B* - 1 to *B* + 2, and
       runs its reference sessions and restarts at shift rates N of 1, 2, 3
       and 8. Built without the checkers, start_busy fails on the first fault
       (``SM_SESSION`` lost) and abort_restart on the second (the first shift
       one cycle late at N = 2). A second ``ctl.start`` in *B* at N = 1 that
       meets no clear leaves the ports unchanged.
     - A limit of the scoreboard at N = 1 only. The bound assertions catch
       both faults in every simulation, and ``make formal-session_start``
       proves the rules.

   * - Proof harnesses
     - The proofs start from reset and never reset again. ``capture_scan_en``
       replaces the session controller with a model, and its lemmas read the
       sequencer's state and timer, so a new state encoding needs a harness
       edit. ``abort_idle`` checks the pattern generator's sync wait, step
       train and seed load, not its other internal flops.
     - A limit of the proofs.

   * - Reference model
     - One global instance, so a testbench cannot run two models at once. The
       model gives the session control (arbitration, the busy window, the
       result, the session flags and their interrupt events), but not the APB
       port or the interrupt register, which the top-level testbench predicts
       from the specification.
     - A limit of the model.

   * - ``sm_start`` across a reset
     - A reset by ``rst_n`` ends a session with no result, so an ``sm_start``
       whose ``done`` has not risen by then is never answered, and the next
       ``done`` can belong to a software session. The specification (Reset)
       makes the safety manager see ``rst_n`` and take a reset after its
       ``sm_start`` as a failed self-test.
     - A rule for the integrator. The block's state is reset.

SRAM BIST engine
----------------

Every unit of the block is built and runs at the top level. The items below
are its open targets and weaknesses.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Item
     - Description
     - Corruption or hang
   * - ``sm_start`` across a reset
     - A reset by ``rst_n`` ends a session with no result, so an
       ``sm_start`` whose ``done`` has not risen by then is never answered.
       The specification (Reset) makes the safety manager see ``rst_n`` and
       take a reset after its ``sm_start`` as a failed self-test.
     - A rule for the integrator. The repair registers keep their values.
   * - Gate-level checks
     - ``make gate-test-mbist_small`` and ``make gate-test-mbist_soc`` run
       three tests and one seed on each netlist, with zero-delay cell models
       and without the bound checkers. Verilator evaluates the platform's UDP
       flop model out of order, so every Verilator gate-level run takes a
       plain flop model, and only the Icarus runs from X use the platform's
       own. ``make gate-flop-compare`` shows the two models equal on one
       stimulus of the small netlist only.
     - A limit of the check.
   * - Size of the SoC build
     - ``make synth-mbist_soc`` maps the SoC build to 31,730 cells and 4,572
       flops, above the plan's estimate of about 20,000 cells and 4,000 flops.
       Each analyzer keeps its own 64-bit first-set-bit search, and the fail
       log holds 16 entries of 97 bits in flops.
     - None. One shared search on the raw mask per memory would roughly halve
       the analyzers, but changes the structure that the plan names.
   * - Idle time between elements
     - A cell's idle time between two elements follows the largest word count
       of the pass, so a retest over fewer memories than the analysis pass can
       pass a spare with a retention fault that a later run over all memories
       finds. A round 1 analysis over fewer memories can likewise see no fail
       and end the memory repaired with no spares.
     - None. Retention is meant to be tested with pause elements, whose length
       is the same in every pass.
   * - Requests that meet in the testbench
     - ``mbist`` abort_meet, abort_repair_reset, abort_end_repair_reset,
       start_chain, staging_meet, log_pop, irq_meet, log_restart, chain_writes,
       commit_read, repair_reset_end and abort_read drive requests that meet,
       on the small and SoC builds with one or two seeds. log_restart starts
       accepted, refused and aborted sessions while the fail log still holds
       entries, full with drops or with its pointers moved by pops.
       chain_writes writes ``ALGO``, the repair registers and ``SESSION_CFG``
       in R + 1 of an ``sm_start`` arbitrated in E. commit_read reads repair
       registers decided in E - 1. repair_reset_end drives ``repair_rst_n``
       low in E - 3, E - 2 and E - 1 of repair sessions that commit memory 0
       or leave it alone, and the testbench's mirror applies the commit at
       the end of E - 1, over the reset values. abort_read aborts with a
       failing read issued in each cycle from Q - 3 to Q + 2. An APB start
       cannot be followed by a write in R + 1, because its own access
       completes in R + 1. Not tested: write data or strobes that change in
       an intruding setup phase, which the specification leaves open.
     - None known.
   * - Setup phase inside an open APB access
     - ``mbist`` setup_in_access drives a setup phase in the decision cycle
       of an open access while the block is idle, and setup_in_session does
       so in writes refused as busy or under ``LOCK``, in accepted writes and
       in reads while a session runs, each time with a register of other
       refusal rules. Both pass on the small and SoC builds with two seeds.
       The intruding setup keeps the strobes and write data of the open
       access, because the bound APB checker reports a change of either as a
       protocol error.
     - None known.
   * - Reference model's faults
     - A coupling fault's victim never disturbs a further cell, address-decoder
       faults act on physical words after the repair mapping, and a memory
       takes at most 64 faults. The model does not cover the register file,
       and the testbench predicts ``repair_rst_n`` from its own mirror.
     - A limit of the model.
   * - Checker properties
     - Verilator 5.052 never fires a property whose antecedent spans several
       cycles when its consequent is joined by a top-level ``||``, and it
       matched only the longer delay of a ``##[1:2]`` antecedent. No checker
       uses either form. In a one-off probe outside CI, each of the 127
       properties of ``rtl/mbist/checkers`` fired on a deliberate fault
       planted in a copy of the RTL (122 properties) or of a testbench APB
       master (5). ``a_load_within_test_en`` failed with no fault in
       abort_repair_reset and in abort_drain seeds 5, 13, 14 and 16, because
       it read the controller's own load flop, which stays high when an abort
       wins in E - 1, and it now reads the load that the ports see.
       ``a_aborted_start_silent`` now covers the whole drain. A property
       inside a generate loop was shown to fire for one instance only. Every
       assertion of the three proof harnesses now has a concurrent twin in
       the checkers, and each of the 13 twins added for that fired on its own
       deliberate fault in a copy of the RTL. ``a_read_in_test`` was reached
       by soc abort_meet only, and abort_read now reaches it on the small,
       SoC and multi2 builds, as a fault that drops test mode at an abort
       showed. Three deliberate faults passed the earlier tests with the
       checkers off: a refused ``PAUSE_CYCLES`` write reaching staging, the
       log's write pointer moving on a drop, and a head read from the wrong
       entry, which this row then held that the ports could not show.
       busy_writes and lock now read back every guarded register after
       refused writes, log_full and log_full_pop pop a full log between
       drops and read back every entry and ``LOG_DROPPED``, and log_meet
       reads the head right after a pop of a one-entry log that meets a
       taken event. Built without the checkers, these tests fail on each of
       the three faults and on a fourth, a head not taken from the event in
       that meeting, which passed log_meet before. The APB checker's block
       properties now follow its own model of decision cycles and its own
       copy of each access's request, so a setup phase inside an open access
       starts no access for them, and m_access_follows_setup and
       m_request_stable accept that setup phase and no other departure. In a
       second probe outside CI on the small
       build, each of the 23 properties changed for this fired on a
       deliberate fault planted in a copy of the RTL (21 properties) or of
       the testbench APB master (2).
     - A limit of the checkers.
   * - Fail-log entries without reset
     - The 16 log entries are data flops with no reset. ``make
       gate-test-mbist_small`` shows in Icarus that the head reads zero while
       the empty log's entries are still unknown. The formal proofs treat
       unknown values as free inputs, so they cannot show an X.
     - None.

Streaming-scan network
----------------------

Every unit of the block is built and runs at the top level. The items below
are its open targets and weaknesses.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Item
     - Description
     - Corruption or hang
   * - Reach of the proofs and gate-level checks
     - The formal proofs cover one unit each at small sizes, except
       ``ssn_network``, which covers the controller with one or two whole
       hosts on an 8-bit bus, with packets of up to 16 bits, up to 3
       patterns, 3 shift packets and 7 capture packets. It proves the time
       from the word that completes the last trailer to ``done``, and that no
       shift or capture pulse comes outside a session, at that size only, and
       its harness repeats the top's connections instead of taking the top
       (Verification, Streaming-scan network, Formal proofs). At gate level
       each netlist runs four top-level tests on one seed and a reset from X,
       with zero-delay cell models (``make gate-test-ssn_soc``, ``make
       gate-test-ssn_small``).
     - A limit of the checks.
   * - Saturation of the failing-compare count
     - No simulation reaches 2\ :sup:`32` failing compares, and Verilator
       5.052 ignores ``force`` on the count's flops, so the saturation is shown
       by ``make formal-ssn_count`` and stated by bound assertions that no run
       exercises at the maximum.
     - None. The proof covers every count value.
   * - Shift inside a capture window
     - The scan unit does not hold back a shift slice that arrives inside a
       capture window, because the start check's inequality makes that
       impossible. A configuration that bypassed the check would shift too
       early, which the bound assertion ``a_shift_scan_en`` reports.
     - None for a configuration that the check accepts.
   * - ``done`` before the last out words
     - ``done`` rises when every host has finished, which is before the last
       words that the hosts changed have left the network, by up to
       ``NETWORK_LATENCY`` − 6 cycles. The specification tells a receiver to
       take the out stream by its word count.
     - None at the block. A receiver that stops at ``done`` loses the last
       words.
   * - Reach of the tests
     - A shared compare slice passes on every host only where the hosts have
       the same lanes. On hosts of different lane counts the testbench cores
       capture differently, so broadcast_lanes takes the expected bits from
       one host's core, and the others fail as the model predicts. A separate
       abort can follow a start no earlier than its cycle *R* + 3, which
       abort_sweep and stray_in_check reach, because APB decisions are at
       least three cycles apart. For the same reason no W1C meets the
       ``START_IGNORED`` event at one edge. The event is set at the end of
       cycle *R* + 1 of the ignored start, where the W1C would need its
       decision cycle, and a setup phase placed in the start's decision cycle
       is ignored. patterns_long runs 70,000 patterns on the small build, and
       larger ``PATTERNS`` values (up to 2\ :sup:`24`) are only
       start-checked. Every pattern takes at least ``WINDOW`` words, so
       2\ :sup:`24` patterns take over 8·10\ :sup:`7` cycles, which is more
       than an hour at the 19,000 cycles per second of patterns_long without
       coverage (``make ssn-top-test``). The testbench and the model also
       hold each session's whole stream, and the model generates at most
       2\ :sup:`27` bits of it. The model's self-test checks its random
       sessions against a second derivation written from the same reading of
       the specification.
     - A limit of the tests.
   * - Setup phase inside an open APB access
     - apb_stray and cover_setup_in_access place a setup of another access
       in the decision cycle of an open access. stray_in_check places one in
       every decision cycle from *R* + 3 to *K* + 1 of refused and accepted
       starts, and holds about half of them through the completion cycle.
       reads_busy reads every register while ``STATUS.BUSY`` is high, in
       sessions, drains and refused starts' checks. Two deliberate
       register-file faults, each planted in a copy of the RTL, fail every
       reads_busy run on the small and SoC builds with the checkers on and
       off: reads refused while busy, and reads that return zero while busy.
     - None known.
   * - Reach of the node and repeater checkers
     - ``a_outside_unchanged`` checks the values that the specification fixes
       at the node: every bit outside the out bits of a shift-type packet's
       unload slice leaves unchanged, and the out bits of shift-type packets 0
       to ``S`` leave as zero. The later out bits are samples of the core,
       which the node cannot see, so ``a_out_bits_source`` checks only that
       they come from the scan unit's ``out_bits``, or from ``out_bits_prev``
       in the word that completes their slice. Their values are compared with
       the reference model in the top-level tests and with a bit-serial stream
       in the node testbench. The ``ssn_stream`` proof finds the packet kinds
       and the session end from its own count of words and packets, but
       proves no out-bit values. The repeater checker takes ``STAGES`` from
       the hop that it is bound to. The top checker takes every hop's stage
       count from the top's ``HOP_STAGES`` instead, so a top that gives a hop
       the wrong count fires ``a_host_arrival`` or ``a_network_latency``. It
       reads the top's bus links and marker by their names in
       ``rlb_ssn_top``, so a change of those names needs a bind edit. At 0
       stages both checkers compare a hop's ports in the same cycle.
     - None known.
   * - Size of the SoC build
     - ``make synth-ssn_soc`` maps the SoC build to 32,559 cells and 4,961
       flops. Each node keeps its word in three internal stages and a
       registered set of position values for the next word, which the fixed
       latency of 4 and the one-cycle funnel call for.
     - None.
