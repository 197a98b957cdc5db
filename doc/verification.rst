Verification
============

The design is checked at the levels below, all but the gate-level checks run by
``make ci``. It runs every check as a make job of its own, one per core, starting
with the longest builds, and runs ``make coverage`` after the tests whose data it
reads. Expected values
come from the C reference model (``dv/model``), which is written from the
interface specification, or from another independent implementation, never
from the RTL.

.. list-table::
   :header-rows: 1

   * - Level
     - What it checks
     - Make target
   * - Reference model self-test
     - hand-computed cases of every table, step and rule of the model
     - ``make model-test``
   * - Unit testbenches
     - the pattern generator and the capture sequencer, driven through their
       interfaces and compared with the model every strobe and every cycle
     - ``make unit-test``
   * - Top-level tests
     - every port every cycle against the model and a predictor of the
       specification's control rules, with CUT, clock-gate, APB, safety-manager
       and tester models, in the small, large and corner builds. The model's
       session control gives the arbitration, the busy window, ``done``,
       ``pass``, ``fail`` and the session flags
     - ``make top-test``
   * - Bound checkers
     - concurrent assertions of every unit (``rtl/checkers``), active in every
       simulation
     - all simulation targets
   * - galois
     - primitive polynomials, phase-shifter rows and separation, and the LBIST
       and deterministic linear maps recomputed from RTL impulse responses
     - ``make galois-check``
   * - Four-state masking
     - X on masked chains never reaches ``chan_out`` or the signature, in Icarus
       Verilog
     - ``make icarus-test-small``
   * - Encoding and fault coverage
     - the encoding-rate target, and the coverage of the demonstration CUT on a
       fault sample (the full runs are ``make coverage-lbist`` and
       ``make coverage-topup``)
     - ``make encode-check``, ``make test``
   * - Coverage
     - line and branch coverage of ``rtl/`` and the test plan's cover points,
       from the runs of ``make test``
     - ``make coverage``
   * - Mutants
     - deliberate one-line RTL faults, each caught by a named test
     - ``make mutants``
   * - Gate-level checks
     - the small build's synthesized netlist with the platform's cell models
       passes the top-level test ``lbist_random`` in Verilator, and leaves
       reset from X with every control output known in Icarus Verilog
     - ``make gate-test`` (outside CI, after ``make synth-small``)

Every top-level and unit test starts the flops of the design from random
values drawn from its seed (``+verilator+rand+reset+2``), so a test fails when
the block relies on an initial value. The top-level tests also reset the block
in mid-session and in mid-access with
requests that the reset must ignore, and place aborts and second starts in the
cycles around a snapshot and at both ends of the busy window.

The top-level test list is ``dv/tests/cases/top_tests.list``. A line marked
``known`` is a listed known issue whose failure does not fail CI. The list has
none at present.

Coverage
--------

Line, branch and cover-point coverage is collected by the test runs of ``make
test`` itself, so the test list runs only once. The unit and top-level
testbenches are built with Verilator's ``--coverage-line`` and
``--coverage-user``, and every test run writes its own data file to
``build/coverage/data`` (``+verilator+coverage+file``).
``dv/coverage/coverage.vlt`` turns line coverage off in the testbench and in the
bound checkers, so only ``rtl/`` is counted, while the cover properties of the
checkers still count. Toggle coverage is not collected. The mutant builds take
``TB_VFLAGS`` and ``UNIT_VFLAGS``, which carry no coverage flags. In a clean
``build/`` folder, ``make test COVERAGE=0`` builds and runs the tests without
coverage, after which ``make coverage`` fails for lack of data.

``make coverage`` runs no simulation. It needs one data file for every unit test
and for every top-level test that is not marked ``known``.
``scripts/coverage_report.py`` merges the files with ``verilator_coverage``,
converts them to lcov data and totals the line and branch records of every file
of ``rtl/`` outside ``rtl/checkers``. The check fails when:

* a data file is missing, or one of the seven units has no coverage records
* the lines or the branches of the RTL as a whole are below 90%
* an exclusion does not match exactly one place in its file, or removes no
  coverage record
* a cover point has no hit, or is declared but built into no testbench

The report goes to ``build/coverage/report.txt`` and every unhit line and branch
arm to ``build/coverage/unhit.txt``.

Verilator counts a line when the block that contains it runs. Every arm of an
``if``, of a conditional operator and of a ``case`` counts as a branch. Code in a
generate branch that no build elaborates, such as the elaboration-time
``$error`` checks, has no count at all.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.tsv`` with its reason. An
entry names its file, its kind (``lines``, a whole ``function``, or one branch
arm) and the text of the line, so that edits elsewhere in the file do not move
it. Code is excluded only where it cannot run in the block, or where Verilator
cannot count it:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``default`` arms of the state registers in ``rlb_session_ctrl``,
       ``rlb_capture_seq`` and ``rlb_compactor``
     - the registers only ever load a named state
   * - ``default`` arms of ``setting_word`` and ``setting_update`` in
       ``rlb_regfile``
     - both functions are called with the named register indices only
   * - ``tree_stages``, ``binomial``, ``ps_pattern_index``, ``ps_row`` and
       ``ps_table_ok`` in ``rlb_pkg``
     - constant functions, called at elaboration only
   * - the arm of the mask-table merge state that meets a session read
     - a table write is accepted in cycle *R* + 1 at the latest and merges in
       *R* + 3, and the first session read of the table comes no earlier than
       *R* + 6
   * - the ``if`` arm of ``capture_length`` in ``rlb_pkg``, whose body is a
       ``return``
     - Verilator 5.052 never counts an ``if`` arm whose body is a ``return``
       (shown on a four-line function called with both conditions), and this
       arm runs in every simultaneous capture window

Cover points
~~~~~~~~~~~~

The cover points are cover properties in bound checkers of their own,
``rtl/checkers/rlb_*_cover.sv``, one per unit that sees the event. They are
listed in ``rtl/checkers/rlb_checkers.f``, and the unit testbenches take those of
their unit. The hit count of each point is read from the merged data file and
summed over every build and test, because Verilator's ``get_coverage()``
returns 0. Two properties of Verilator 5.052 shape the files. It merges the
cover properties of a generate loop into one point, so every value that needs
its own count has its own property. ``$assertoff`` also turns cover properties
off, so the pattern-generator testbench turns off only the assert directives
(``$assertcontrol``) in the sessions that load a zero seed.

The chain-length point, ``c_shift_length_max_beside_one``, sees only the shift
length and ``LONGEST_CHAIN``. The chains of one flop beside it come from the
generic CUT model's chain table, which has them in every build with
``LONGEST_CHAIN`` above 1.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Event
   * - ``rlb_session_cover.c_sm_start_beats_apb_start``
     - APB start and ``sm_start`` arbitrated in one cycle while idle
   * - ``c_abort_beats_start_busy``, ``c_idle_abort_with_start``
     - abort and start arbitrated in one cycle, busy and idle
   * - ``c_ctrl_start_and_abort``, ``c_idle_abort``
     - ``CTRL`` write with ``START`` and ``ABORT``, abort of an idle block
   * - ``c_apb_start_busy``, ``c_sm_start_busy``, ``c_sm_start_lost_to_abort``
     - starts ignored as busy, and an ``sm_start`` that loses to an abort
   * - ``c_abort_ends_claimed_session``, ``c_abort_claimed_by_tie``
     - abort of a session that the safety manager claims, and one whose only
       claim is the ``sm_start`` that loses to it
   * - ``c_start_in_last_busy_cycle``, ``c_start_as_done_rises``
     - start arbitrated in cycle *E* - 1 and in cycle *E*
   * - ``c_abort_in_last_busy_cycle``, ``c_abort_meets_refusal``
     - abort arbitrated in *E* - 1, and in *B* - 1 of a refused start
   * - ``c_start_after_abort``, ``c_restart_after_mid_shift_abort``
     - start arbitrated in *Q* + 2, and a session that ends normally after an
       abort in mid-shift
   * - ``c_cfg_error_*`` (ten points)
     - each ``CFG_ERROR`` cause in a refused start
   * - ``c_shift_length_max_beside_one``, ``c_shift_length_one``
     - a session ending with ``L`` = ``MAX_CHAIN_LENGTH`` = ``LONGEST_CHAIN``,
       and with ``L`` = 1
   * - ``c_det_warmup_zero``, ``c_det_warmup_max``, ``c_det_warmup_fit_edge``
     - deterministic sessions ending with ``W`` = 0, ``W`` = ``DECOMP_WIDTH``,
       and (``W`` - 1)·\ ``N`` exactly ``SETTLE`` + ``C``
   * - ``c_reseed_with_mask_change``, ``c_history_full``
     - a reseed and a mask change on one pattern boundary, and the 64th
       history entry written
   * - ``rlb_capture_cover.c_pulses_1`` to ``c_pulses_4``
     - capture windows with 1 to 4 pulses per domain
   * - ``c_settle_min``, ``c_settle_max``, ``c_gap_zero``, ``c_gap_max``
     - ``SETTLE`` of 1 and 255, and staggered windows of two or more domains
       with ``GAP`` 0 and 15
   * - ``c_simultaneous``, ``c_four_pulses_eight_staggered``
     - a simultaneous window of two or more domains, and four pulses across
       eight staggered domains
   * - ``rlb_chain_cover.c_shift_divider_1`` to ``c_shift_divider_8``
     - shift strobes at 1/1 to 1/8 of the clock
   * - ``rlb_pattern_cover.c_weight_half``, ``c_weight_quarter``,
       ``c_weight_three_quarters``, ``c_low_toggle_hold``
     - LBIST shift strobes with a group at each weight code, and with a group
       held by low-toggle fill
   * - ``c_zero_guard_load``, ``c_zero_guard_reload``, ``c_zero_guard_step``
     - the zero guard on the first ring load of a session, on a later reload,
       and on a ring step
   * - ``rlb_compactor_cover.c_all_chains_masked``, ``c_some_chains_masked``
     - unloads with every chain masked and with some chains masked
   * - ``c_mask_read_waits``
     - a register access to the mask table that waits for a session read
   * - ``rlb_regfile_cover.c_sig_read_busy``, ``c_hist_read_busy``
     - ``SIG_LO`` and history reads while a session runs
   * - ``c_hist_read_meets_snapshot``
     - a history read of the entry that a snapshot writes in the same cycle
   * - ``c_ctrl_start_and_lock``, ``c_irq_clear_meets_event``
     - ``CTRL`` write with ``START`` and ``LOCK`` while unlocked, and a W1C that
       meets an event on the same bit
   * - ``c_seed_write_busy``, ``c_mask_write_busy``, ``c_mask_read_busy``
     - seed and mask-table writes refused while busy, and a mask-table read
       while busy
   * - ``c_staging_write_in_start_cycle``, ``c_staging_write_after_start_cycle``
     - staging writes whose decision cycle is *R* and *R* + 1 of a start
   * - ``c_table_write_after_start_cycle``
     - a seed or mask-table write whose decision cycle is *R* + 1 of a start

The directed tests ``cover_abort_refused``, ``cover_start_at_abort_end`` and
``cover_start_after_abort`` (``dv/tb/rlb_tb_cover_tests.svh``) reach the
abort and start timings that no other test reached.

Results
~~~~~~~

Measured by ``make test`` followed by ``make coverage``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rlb_capture_seq``
     - 120 of 120 (100.0%)
     - 140 of 140 (100.0%)
   * - ``rlb_chain_if``
     - 48 of 48 (100.0%)
     - 54 of 54 (100.0%)
   * - ``rlb_compactor``
     - 71 of 71 (100.0%)
     - 85 of 85 (100.0%)
   * - ``rlb_misr``
     - 19 of 19 (100.0%)
     - 23 of 23 (100.0%)
   * - ``rlb_pattern_gen``
     - 145 of 145 (100.0%)
     - 183 of 183 (100.0%)
   * - ``rlb_regfile``
     - 224 of 224 (100.0%)
     - 242 of 242 (100.0%)
   * - ``rlb_session_ctrl``
     - 215 of 215 (100.0%)
     - 251 of 251 (100.0%)
   * - ``rlb_pkg``
     - 15 of 15 (100.0%)
     - 1 of 1 (100.0%)
   * - ``rlb_ram_1r1w``
     - 2 of 2 (100.0%)
     - 3 of 3 (100.0%)
   * - ``rlb_ram_sp``
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - Total
     - 863 of 863 (100.0%)
     - 988 of 988 (100.0%)

The ``rlb_pkg`` and RAM wrapper rows are the package functions and RAM models
that run in simulation. Continuous assignments without a conditional operator
have no count, so the line figure covers procedural code and conditional
assignments only. Every one of the 72 cover points is hit. Two are hit once each:
``c_ctrl_start_and_lock`` and ``c_staging_write_in_start_cycle``.
``build/coverage/report.txt`` gives every count. The zero guard on a
deterministic reload (``ring <= pattern_seed_zero ? GUARD_STATE :
pattern_seed``) is reached by the pattern generator's unit test
pg_det_zero_seed only, because the start check refuses a zero seed at the top
level.

Cost of coverage
~~~~~~~~~~~~~~~~

Coverage makes the tests slower and their builds longer. Each top-level test of
three builds was run with a binary built by ``make build/tb_<name>/Vtb_top`` and
with one built the same way under ``COVERAGE=0``, alternating on the same
machine while other jobs ran:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Without coverage
     - With coverage
     - Ratio
   * - small
     - 51
     - 21.2 s
     - 30.5 s
     - 1.44
   * - smallcut
     - 8
     - 31.2 s
     - 42.9 s
     - 1.38
   * - large
     - 27
     - 35.0 s
     - 56.4 s
     - 1.61

The Verilator and C++ build takes about twice as long (small 35 s against
73 s, large 45 s against 109 s). Without ``--output-split-cfuncs`` the unit
build with 2,048 chains spent over 15 minutes in one C++ function that
registers the coverage points, so ``dv/coverage/coverage.mk`` splits it.

Test plan
---------

Every scenario of the test plan is run by at least one top-level test. Its
ports are compared with the reference model in every cycle, and its register
reads with the specification's rules. The tests named ``plan_*`` add the checks
listed with them. You run one
with ``make build/tb_small/Vtb_top && build/tb_small/Vtb_top +test=NAME +seed=N``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Scenario
     - Test
     - Build
   * - Chains of length 1 beside chains of the longest length. Pad bits and
       the bits held by uncaptured domains are checked against the loads
     - ``plan_chain_lengths``
     - small, small300
   * - A reseed and a mask change on the same pattern boundary
     - ``mask_reseed_boundary``
     - small, large
   * - All chains masked
     - ``mask_all``
     - small, large
   * - Four capture pulses across eight staggered domains
     - ``capture_stagger8``
     - small, large
   * - Abort in mid-shift, then a restart with a bit-identical signature
     - ``abort_restart``, ``det_abort``
     - small, small300, large, small1
   * - Abort requested in *R* + 1 to *R* + 4 by either source, so that the
       clear meets *B* - 1 to *B* + 2, with ``STATUS`` and ``IRQ_STATUS``
       after it, then a restart with a bit-identical signature, at shift
       rates N of 2, 3 and 8 against reference sessions at each rate
     - ``abort_restart``
     - small, small300, large
   * - Signature and history reads while a session runs
     - ``sig_read_live``, ``hist_read_live``
     - small, large, large8, small1
   * - APB start and ``sm_start`` in one cycle, idle and busy
     - ``start_busy``, ``plan_collisions``
     - small, small1
   * - A start and an abort in one cycle, for each pair of sources, idle and
       busy
     - ``plan_collisions``, ``request_rules``
     - small, small1, large
   * - ``sm_start`` and an abort from either source arbitrated in one cycle
       while busy, early, in mid-session and in *E* - 1. ``SM_MISSED`` is set
       and ``done`` and ``fail`` rise in *Q* + 2
     - ``sm_abort_tie``, ``request_timing``, ``plan_collisions``
     - small, large
   * - An APB start in *R*, an ``sm_start`` ignored in *R* + 46, ``CTRL.ABORT``
       in *R* + 72 and ``CTRL.START`` in *R* + 80 (P = 1, ``L`` =
       ``LONGEST_CHAIN``). ``done`` and ``fail`` rise in *Q* + 2, which the
       safety manager takes as its answer, and the second session passes with
       a rise of its own
     - ``sm_missed_abort``
     - small
   * - ``CTRL.ABORT`` into a session that ``sm_start`` started, in mid-session,
       in *E* - 1, and in *R* + 2 and *R* + 3 of an accepted and a refused
       start. ``done`` and ``fail`` rise in *Q* + 2, with ``CFG_ERROR`` only
       for the refusal aborted in *R* + 3
     - ``sm_session_abort``, ``abort_restart``, ``infield``,
       ``cover_abort_refused``
     - small, small300, large
   * - Random ``sm_start`` and abort requests over sessions from either source,
       accepted and refused, with aborts in *R* + 2, *R* + 3, mid-session,
       *E* - 1 and *E*. A safety-manager scoreboard at the ports requires for
       every ``sm_start`` rise a rise of ``done`` from its *R* + 2 on, no later
       than two cycles after the *E* that a session started in its *R* would
       have, exactly in *E* or *Q* + 2 of the session it started, and ``pass``
       only when that session ran to *E* with a matching golden and no missed
       ``sm_start``
     - ``sm_claim_random``
     - small, large
   * - A start while busy, from each source, and in the last busy cycle
       and the first idle one
     - ``start_busy``, ``plan_collisions``
     - small, small1
   * - An APB start in the first, an early, a late and the last busy cycle,
       with every interrupt enabled, the history on and the golden changed in
       staging after *R*. ``SM_SESSION``, ``SM_MISSED``, ``HIST_COUNT``, the
       cycle of ``done`` and the result stay those of the running session
     - ``start_busy``
     - small
   * - A start under ``LOCK``
     - ``lock``, ``infield``
     - small
   * - An abort while idle, from each source, and an abort arbitrated in the
       last busy cycle and the first idle one
     - ``start_busy``, ``request_rules``, ``plan_collisions``
     - small, small1, large
   * - An APB setup in the last cycle of a reset (a write, ``CTRL.START`` and
       a read), followed by an idle master, the same setup again or another
       setup in the first cycle after the reset. The setup made in reset is
       never performed, and the one after it is decided in the next cycle
     - ``reset_apb_edge``
     - small, large
   * - Each ``CFG_ERROR`` cause alone in a refused start
     - ``plan_cfg_causes``
     - small, small1
   * - Weight codes 0.25, 0.5 and 0.75 and low-toggle on a group. The fraction
       of ones per code and the hold of every group are checked against their
       definitions
     - ``plan_weights``
     - small
   * - Every shift divider from 1/1 to 1/8, with the per-pattern period
     - ``plan_shift_div``
     - small
   * - Capture pulses 1 to 4, ``SETTLE`` 1 and 255, ``GAP`` 0 and 15
     - ``plan_capture``, ``capture_stagger8``
     - small, large
   * - Deterministic mode at ``W`` = 0 and at the largest ``W`` that the start
       check accepts (N = 1 and N = 8), and one step beyond it refused
     - ``plan_warmup``
     - small, small1
   * - The zero guard after the first ring load, after a reload and after a
       reseed, in a warm-up step and in a shift step
     - ``plan_zero_guard``, ``det_zero_guard``
     - small, small1, large
   * - The zero guard on a zero seed load and on a deterministic zero step,
       and the cycle of its pulse
     - ``pg_zero_guard`` (unit testbench)
     - all pattern-generator builds
   * - The zero guard on a deterministic reload from a zero seed copy, after
       the sync event and at every later pattern, at N = 1 and N = 8, with
       ``ps_data`` from the guard state checked against the model. Where
       ``PRPG_WIDTH`` is below ``DECOMP_WIDTH``, a seed that is zero only in
       its low ``PRPG_WIDTH`` bits is not guarded
     - ``pg_det_zero_seed`` (unit testbench)
     - all pattern-generator builds
   * - The history filling to 64 entries and setting ``HIST_FULL``
     - ``history``
     - small, large8, small1

A zero seed in use is refused by the start check, so at the top level the zero
guard can only fire on a ring step. Its firing on a load, in LBIST mode and on a
deterministic reload, is checked in the pattern-generator testbench, which
drives the seed port directly.

Mutation testing
----------------

Mutation testing checks that the tests notice a wrong line of RTL. The faults are
deliberate test bugs, listed in ``dv/tests/cases/mutants.tsv``, and each one is
applied to its own copy of ``rtl/`` under ``build/mutants/`` and never to the
design itself. You run them with ``make mutants``.

Drawing the faults
~~~~~~~~~~~~~~~~~~

``scripts/draw_mutants.py`` collects the lines of logic of the seven units
(assignments, conditions and case items whose text occurs once in the file, so
comments, declarations and port lists are left out) and splits them into control
lines (conditions and everything that decides when something happens) and data
lines (values such as the ring, the phase shifter, register contents, read data,
the compactor trees and the MISR). It orders each unit's lines with ``shuf``,
whose ``--random-source`` is a byte stream made from the seed, so the same seed
and the same RTL give the same draw. The first draw takes 30 lines by a fixed
quota per unit, 15 control and 15 data. Each line gets one fault from this list:

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``invert-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap-and-or``
     - the first ``&&`` or ``||`` (else ``&`` or ``|``) is swapped
   * - ``change-comparison``
     - ``==`` and ``!=`` swap, ``<`` becomes ``<=`` and so on
   * - ``off-by-one``
     - the first constant outside an index grows by one
   * - ``drop-term``
     - one operand of an ``^``, ``|`` or ``||`` is removed
   * - ``swap-ternary``
     - the branches of ``c ? a : b`` are swapped
   * - ``reset-value``
     - the value assigned in a reset branch is inverted
   * - ``stick-0``, ``stick-1``
     - the right-hand side is replaced by ``'0`` or ``'1``

A line takes the operators that change it in rotation by its place in the draw,
and it is stuck at 0 or 1 only where no other operator applies. A row names its
line by the old text, so edits elsewhere in the file do not move it. Rows are
only ever added: run the script again with a new ``--seed`` and ``--count`` to
add rows. A row leaves the table (status ``removed``) only when its line is gone
or its mutant did not build in the last run.

Running the faults
~~~~~~~~~~~~~~~~~~

``make mutants`` first builds every testbench that the table names on an
unchanged copy of the RTL and runs each named test there, so a test that fails
on its own is reported instead of counted as a kill. It then runs one check per
row, side by side with the other checks, one per core. A check copies ``rtl/``,
replaces the line, verilates the testbench into one compile unit, reuses the
Verilator runtime objects of the baseline build, and runs the test. The
top-level testbenches are compiled without optimization (``-O0``), because their
tests end within seconds and the compile is most of a row's time. The table
picks for every row the fastest test that should catch it: the unit
testbenches for the pattern generator and the capture sequencer, and a short
top-level test otherwise.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Check
   * - killed
     - ``TEST FAILED``, a failed assertion or the cycle watchdog
     - pass
   * - survived
     - the test passed
     - fail, unless the row is waived or proved equivalent
   * - no build
     - the mutant does not compile; the row leaves at the next draw
     - fail
   * - timeout
     - the wall-clock limit (``MUTANT_TIMEOUT``) ran out
     - fail

A row with status ``waived`` carries its reason in the table, and the summary
fails when more than two rows are waived. A row with status ``equivalent``
passes only when ``eqy`` proves the unchanged and the mutated unit equal at
every port from reset (``dv/mutants/<row>.eqy`` with its flat wrapper, strategy
``abc pdr``).

Results
~~~~~~~

The table holds 34 rows: the 30 of the first draw, of which four left when
their lines were rewritten (m08, m10, m11, m13), three from a second draw (m31
to m33) and one from a third (m34). The draw gave m34 the ``registers`` test,
which it survived because that test writes no mask-table entry, so its row names
``mask_apb``. Of the 30 active rows, 27 are killed by their tests. m19 is proved
equivalent, and m05 and m06 are waived with the reasons in the table. All three
replace a reset value that is overwritten before it is first read.

The compactor's two-stage tree (m26) is elaborated only where more than 64
chains feed one channel, so the table runs that row on the ``top_tree2`` build
(the small build with 128 chains and one channel), which ``dv/mutants.mk``
defines.

Formal proofs
-------------

SymbiYosys proves the properties that simulation reaches least easily, on the
units themselves at small sizes. Each proof is a ``.sby`` file in
``dv/formal`` with a harness that instantiates the unit, drives its inputs and
states the property as immediate assertions over registered state. You run all
of them side by side with ``make formal``, or one with ``make formal-NAME``
(for example ``make formal-ring_nonzero``). A file that covers several sizes
runs each as an sby task in ``build/formal/NAME_TASK``, and the check passes
only when every task ends with PASS. The control harnesses hold ``rst_n`` low
in their first cycle only, so a reset during a session is not covered, and the
times are from one ``make formal`` run with two proofs at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 30 10 10 20

   * - Property
     - Unit and size
     - Engine
     - Depth
     - Result
   * - The ring is never all zero, and in an LBIST session the PRPG stages are
       never all zero and the stages above ``PRPG_WIDTH`` stay zero
       (``make formal-ring_nonzero``)
     - ``rlb_pattern_gen``, 16 chains, 2 channels, 2 domains, ``PRPG_WIDTH``
       16 with ``DECOMP_WIDTH`` 16, 17 and 24, and ``PRPG_WIDTH`` 32 with
       ``DECOMP_WIDTH`` 64
     - abc pdr
     - unbounded
     - PASS
   * - A masked chain never changes the compactor flops, ``chan_out``, the
       signature or ``match`` (``make formal-mask_isolation``)
     - two copies of ``rlb_compactor`` and ``rlb_misr``, 2 mask entries,
       ``MISR_WIDTH`` 16, 16 chains on 2 channels (one tree stage) and 130
       chains on 2 channels (two tree stages)
     - smtbmc yices, k-induction
     - unbounded (induction length 3)
     - PASS
   * - A single-bit error on an unmasked chain in one unload cycle leaves the
       two signatures different in every later cycle
       (``make formal-single_bit_error``)
     - two copies of ``rlb_compactor`` and ``rlb_misr``, 2 mask entries,
       ``MISR_WIDTH`` 16, 16 chains on 2 channels, 130 chains on 2 channels,
       and 32 chains on 32 channels folded onto the 16 MISR stages
     - smtbmc bitwuzla, k-induction
     - unbounded (induction length 5)
     - PASS
   * - Every capture pulse of a domain comes at least ``SETTLE`` cycles after
       its ``scan_en`` fell, a pulse with ``scan_en`` high is always a shift
       pulse, ``scan_en`` is high for at least ``N`` + 3 cycles before a shift
       pulse, and ``scan_en`` never changes in a cycle that pulses its clock
       gate (``capture_scan_en``; ``a_settle_every_capture``,
       ``a_shift_pulse_only``, ``a_margin_before_shift``,
       ``a_scan_en_stable_in_pulse``)
     - ``rlb_capture_seq`` with ``rlb_chain_if``, 2 domains, 16 chains, shift
       length 1 to 4, every capture field free in its legal range. The
       session controller is a model that loads the shadow two cycles before
       ``ctl.start``, issues a phase from ``shift_ready`` or any later cycle,
       and aborts in any cycle of a session. Three lemmas tie the settle count
       to the sequencer timer.
     - ``abc pdr``
     - unbounded
     - pass in 24 s
   * - An abort that acts in its arbitration cycle *Q* + 1 shows in *Q* + 2, and
       from *Q* + 3 until the next winning start the ports, the unit
       interfaces and every unit's session state are idle, and from *Q* + 2
       ``done`` and ``fail`` show whether the session carried a claim of the
       safety manager, with ``pass`` low
       (``abort_idle``; ``a_abort_clear``, ``a_abort_idle``,
       ``a_clear_quiet_until_start``, ``a_abort_result_held``)
     - ``rlb_top``, 16 chains, ``MAX_CHAIN_LENGTH`` 4, 1 channel, widths 16,
       2 domains, 1 group, 1 seed and 1 mask entry, APB master bound to the
       protocol, safety-manager inputs free
     - ``abc pdr``
     - unbounded
     - pass in 7 s
   * - A start wins only on an idle block, ``sm_start`` takes a tie and the APB
       start is flagged ignored, ``ctl.start`` follows exactly one win, busy
       ends only with ``done`` or an abort, a refused start shows ``done``
       and ``fail`` at *B* and holds them until the next win, an abort raises
       ``done`` and ``fail`` and their events exactly when the session carries
       a claim, and an ``sm_start`` lost to an abort sets ``SM_MISSED``
       (``session_start``; ``a_win_on_idle_request``,
       ``a_start_once_per_win``, ``a_tie_to_sm``, ``a_tie_ignored``,
       ``a_busy_ends_with_result``, ``a_refuse_at_b``,
       ``a_refused_result_held``, ``a_abort_no_done``, ``a_abort_claim_done``,
       ``a_abort_claim_events``, ``a_tie_sets_missed``)
     - ``rlb_session_ctrl``, 2 domains, 1 seed entry, pattern count and the
       reseed and mask intervals up to 4 and every other field free, with
       ``sm_start`` and ``sm_abort`` free
     - ``abc pdr``
     - unbounded
     - pass in 3 s
   * - A mask-table access completes within 8 wait states (5 by the design),
       any other register within 1, an accepted write reaches the RAM exactly
       once and a read never writes, a read returns the written bits, and a
       session read always gets the RAM (``mask_port``; ``s_mask_wait_bound``,
       ``s_one_wait_state``, ``a_write_once``, ``a_session_owns_port``)
     - ``rlb_top`` at the size of ``abort_idle`` with 2 mask entries
     - ``abc pdr``
     - unbounded
     - pass in 24 s

Ring harness
~~~~~~~~~~~~

The ring harness plays the session controller within the unit contract. The
shadow configuration changes only between sessions and never in the cycle
before a start, every LBIST start comes with ``seed_load``, and
``shift_adv``, ``pattern_step`` and later seed loads come only inside a
session. A deterministic start may come without ``seed_load``, which the
session controller never issues, so the proof also covers a reload from a seed
copy that was never written: the copy is not reset, and its zero flag resets to
one. Reset, ``clear``, ``chan_in``, ``seed_data`` (zero included),
``capture_arm``, every configuration value and the timing of every strobe are
free, so loads, deterministic reloads and steps in both modes are all reached.
``a_start_seed_load`` checks in simulation that every start loads a seed.

Response miters
~~~~~~~~~~~~~~~

The two response proofs compare two copies of the compactor and the MISR that
start in the same, otherwise arbitrary, state (every flop and the mask table),
so no reset is needed. Both copies see the same configuration, ``start``,
``clear``, ``pattern_step``, ``so_valid`` and mask-port inputs, all free,
except that mask-port words and entries stay inside the table as the register
file keeps them. Only ``so_data`` differs:

* for masking, copy b sees any values on the chains whose active-mask bit is
  set, in every cycle;
* for the single-bit error, copy b sees one bit inverted, once, on a chain
  whose active-mask bit is clear, in a cycle with ``so_valid``. No start,
  abort or reset follows the error, because those clear the signature on
  purpose.

Besides the stated property, each harness asserts that the mask state, the
table and the tree flops of the copies agree, and the error harness asserts
that ``comp.data`` differs in exactly one bit, with ``comp.valid``,
``TREE_STAGES`` cycles after the error. These assertions make the proofs
inductive. The signature difference then steps as the MISR does with zero
input, and every polynomial in the table has a constant term, so no step maps
a nonzero difference to zero. ``MISR_POLY`` is free in every cycle.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The same properties run as concurrent assertions in the bound checkers.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertions
   * - ring_nonzero
     - ``a_ring_nonzero``, ``a_prpg_nonzero``, ``a_upper_zero`` and
       ``a_start_seed_load`` (pattern checker)
   * - mask_isolation
     - ``a_masked_gated``, ``a_masked_parity`` and ``a_masked_chan_out``
       (compactor checker), ``a_step`` (MISR checker)
   * - single_bit_error
     - ``a_masked_parity`` (compactor checker), ``a_step`` and
       ``a_error_kept`` (MISR checker)

A two-copy miter cannot run in one simulation, so ``a_error_kept`` checks the
inductive step instead: a step never maps a nonzero signature to the input fold
alone. The ``bit_flip`` top-level tests flip one scan-out bit in a session and
check that the final signature changes.

Planted faults
~~~~~~~~~~~~~~

The faults below are deliberate test bugs. Each was applied to its own copy of
``rtl/`` under ``build/`` and never to the design, then run through the proofs
and through the simulation named in the last column. The proof column names the
tasks that fail.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Assertion that fires, and where
   * - ``rlb_pattern_gen``: a ring step bypasses the zero guard
     - ring_nonzero FAIL, every task
     - ``a_ring_nonzero``, ``top`` det_zero_guard 1
   * - ``rlb_pattern_gen``: LBIST steps of a wide ring no longer clear the
       stages above ``PRPG_WIDTH``
     - ring_nonzero FAIL in the wide tasks (the 16-stage task has no such
       stages)
     - ``a_upper_zero``, unit pattern_g1 pg_random
   * - ``rlb_pattern_gen``: an LBIST seed load bypasses the zero guard
     - ring_nonzero FAIL, every task
     - none. pg_zero_guard turns the assertions off for its zero-seed
       sessions and fails on its model comparison, and top-level sessions
       never load a zero LBIST seed
   * - ``rlb_session_ctrl``: a deterministic start without ``seed_load``
     - not seen, because the ring stays nonzero (the harness allows such
       starts)
     - ``a_start_seed_load`` and ``a_ring_nonzero``, ``top`` det_session 1
   * - ``rlb_pattern_gen``: the zero flag of the seed copy resets to zero
     - ring_nonzero FAIL in ring16 (the only task run)
     - not run in simulation
   * - ``rlb_compactor``: chain 0 is never masked
     - mask_isolation FAIL, both tasks
     - ``a_masked_gated`` and ``a_masked_parity``, ``top`` mask_all 1
   * - ``rlb_compactor``: ``chan_out`` loads with ``so_valid`` instead of
       ``comp.valid``
     - mask_isolation and single_bit_error PASS, because the fault changes
       both copies alike
     - ``a_masked_chan_out``, ``a_chan_out_load`` and ``a_chan_out_hold``,
       ``top`` lbist_random 1 with the testbench's stop on the first error
       removed in the copy, because the port check stops the test first
   * - ``rlb_compactor``: the second tree stage drops its first partial
     - single_bit_error FAIL in the two-stage task
     - not run, no two-stage simulation build was made
   * - ``rlb_misr``: the fold drops the last channel
     - single_bit_error FAIL, every task
     - ``a_step``, ``top`` lbist_random 1 and bit_flip 1
   * - ``rlb_misr``: the step ANDs the fold in instead of XOR
     - single_bit_error FAIL, every task
     - ``a_step``, ``top`` lbist_random 1 and bit_flip 1. The signature
       stays zero, so ``a_error_kept`` has nothing to check
   * - ``rlb_misr``: the step keeps only the fold
     - single_bit_error FAIL, every task
     - ``a_error_kept`` and ``a_step``, ``top`` lbist_random 1

SRAM BIST engine
----------------

The SRAM BIST block has its own reference model, testbenches, mutant table and
make targets, all run by ``make ci``. The model and the tests are written from
its interface specification.

.. list-table::
   :header-rows: 1

   * - Level
     - What it checks
     - Make target
   * - Reference model self-test
     - hand-worked cycle numbers, address orders, backgrounds, repair cases
       and aborts with and without a claim of the safety manager, and the
       analyzers against an exhaustive search on random fail maps
     - ``make mbist-model-test``
   * - Analyzer testbench
     - ``rlb_mbist_bira`` in every spare configuration, 10,000 random fail
       maps each with good spares and with faulty spares, against its own
       exhaustive search and its own copy of the allocation rule
     - ``make mbist-unit-test``
   * - Top-level tests
     - every memory pin every cycle against the model, the result ports, and
       the registers and the fail log read back after each session, in the
       small, SoC and two multi-memory builds
     - ``make mbist-top-test``
   * - Bound checkers
     - concurrent assertions of every unit (``rtl/mbist/checkers``), active in
       every simulation
     - (all simulations)
   * - Lint and elaboration
     - Verilator ``-Wall`` and slang on the SoC, small and two corner builds,
       and Yosys elaboration that keeps the hierarchy while reading, so that a
       signal driven from two units shows as a conflict
     - ``make mbist-lint``, ``make mbist-elab``
   * - Coverage
     - line and branch coverage of ``rtl/mbist`` from the top-level tests
     - ``make coverage`` (its ``mbist-coverage`` part)
   * - Formal proofs
     - the fail log's order and counts, the APB refusal rules, and the memory
       pins and repair outputs, at small sizes
     - ``make formal`` (the ``mbist_*`` proofs)
   * - Mutants
     - 30 deliberate one-line faults of the block's own draw
     - ``make mbist-mutants``
   * - Gate level
     - the small and SoC builds' netlists under the top-level testbench, and
       reset from X in Icarus Verilog
     - ``make gate-test-mbist_small`` and ``make gate-test-mbist_soc`` (outside
       CI, after ``make synth-mbist_small`` and ``make synth-mbist_soc``)

Reference model
~~~~~~~~~~~~~~~

``dv/mbist/model`` keeps two bit-level copies of every memory, with the same
contents and faults. The testbench's memory models drive one copy with the pins
that the RTL produces, and the model's predictor drives the other with the
access stream that the specification calls for, so a fault that depends on
time (retention) or on the repair inputs (applied exactly two cycles late)
behaves the same in both when the RTL is right. The predictor works out every
pass, slot, fail event, analyzer decision, retest mark, round, log entry and
commit of a session, and an abort or a reset in it. It also checks every
analysis verdict against a search over the subsets of faulty rows, and counts
a disagreement as a model error that fails the test.

Top-level tests
~~~~~~~~~~~~~~~

``dv/tests/cases/mbist_tests.list`` names each test with its build and seed.
Every test starts the flops of the design from random values and runs with the
bound checkers. After each session it reads back ``STATUS``, ``CFG_ERROR``,
``IRQ_STATUS``, every ``MEM_STATUS`` and ``MEM_FAILS``, every log entry and
``LOG_DROPPED``, and the repair registers, and checks the log identity. Each
pass prints a ``PASS_CYCLES`` line with its slots, its measured length and its
budget. The design review table names the test of each review finding.

A safety-manager scoreboard follows every rise of ``sm_start``. It needs a rise
of ``done`` in cycle *R* + 2 or later, and no later than the arbitration cycle
of the next start that wins, and that ``done`` may show ``pass`` only at the
normal end of the session that the ``sm_start`` started. A reset by ``rst_n``
drops the rises that wait.

Coverage
~~~~~~~~

Coverage is collected as for the LBIST block. The four top-level testbench
builds of ``make test`` (small, SoC, multi3 and multi2) are built with coverage,
and every listed test run writes its own data file to
``build/coverage/mbist/data``, named after its check. ``make coverage`` then
measures the block after the LBIST units, in its ``mbist-coverage`` part, and
runs no test. It needs a data file for every listed run that is not marked
``known``. A known run counts when it leaves data but is not required to.
``scripts/coverage_report.py`` reports the files of ``rtl/mbist`` apart from the
LBIST units (``--rtl rtl/mbist``), with the exclusions of
``dv/coverage/mbist_exclusions.tsv``, the same 90% limit for lines and branches,
and the cover points of ``rtl/mbist/checkers``. The exclusions are the
controller's default state arm, the constant functions that only set parameters,
and the port's background function, whose ``case`` arms end in ``return`` and
which Verilator 5.052 never counts (``gonogo_clean`` runs every background
against the model's write data). After ``make mbist-top-test``, ``make
mbist-coverage`` hit 1,015 of 1,015 lines, 785 of 785 branch arms and 87 of 87
cover points from the 151 runs of all four builds.

Test plan
~~~~~~~~~

Every scenario is run by at least one top-level test of ``dv/mbist/tb``. Its
memory pins and result ports are compared with the reference model in every
cycle, and its register reads with the specification's rules. You run one with
``build/mbist_tb/small/Vtb_mbist_top +test=NAME +seed=N +build=small``.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Scenario
     - Test
     - Build
   * - Go/no-go sessions, parallel and serial, with ``FAST_ROW`` 0 and 1
     - ``gonogo_clean``, ``gonogo_faults``, ``first_last``
     - small, multi3
   * - Parallel passes over memories of different geometry, each idle beyond its own words
     - ``mixed_geometry``
     - multi3, multi2, soc
   * - Every background kind, and an element of eight operations
     - ``gonogo_clean``, ``random``, ``long_element``
     - small, multi3, multi2
   * - A pause element pair against retention faults
     - ``retention``
     - small, multi3
   * - Read latency 1 and 2 in one build
     - every test
     - multi3, multi2
   * - Repair with rows only, IOs only, both, and an unrepairable memory
     - ``repair_parallel``, ``repair_serial``, ``multibit``, ``spare_row_bad``
     - small, multi3, multi2
   * - A word with more failing bits than spare IOs, and every analyzer failing
     - ``multibit``, ``random``
     - small, multi3
   * - A faulty spare row, spare IO, both and all, with another round
     - ``spare_row_bad``, ``spare_io_bad``, ``spare_both_bad``, ``spare_all_bad``
     - small, multi3, multi2
   * - A retest fail that marks no spare, ending ``RETEST_FAILED``
     - ``retest_failed``
     - small, multi3
   * - Each ``CFG_ERROR`` cause in a refused start
     - ``cfg_refused``
     - small, multi3
   * - A start ignored as busy from each source, in *E* - 1 and served in *E*
     - ``start_busy``, ``start_chain``
     - small
   * - APB start and ``sm_start`` in one cycle, and a start lost to an abort while busy
     - ``start_tie``, ``reset_meet``
     - small
   * - An abort arbitrated in *R* + 2 and *R* + 3, accepted and refused
     - ``abort_early``
     - small, multi2
   * - An abort in a pass, a pause, after the last slot, between passes, in a
       retest and in a later round
     - ``abort_pass``, ``abort_pause``, ``abort_gap``, ``abort_switch``,
       ``abort_retest``, ``abort_round``
     - small, multi3
   * - An abort in *E* - 1 of a go/no-go and a repair session
     - ``abort_last_cycle``, ``abort_end_repair_reset``
     - small
   * - A second abort during the drain, and an abort while idle
     - ``abort_meet``, ``abort_idle``
     - small
   * - The fail log full with drops, same-cycle fails, and pops that meet a
       take, with the head read right after a one-entry pop that meets one
     - ``log_full``, ``log_pop``, ``log_meet``
     - small, multi3, soc
   * - ``repair_rst_n`` in mid-session, in an abort's drain and at the commit edge
     - ``repair_reset_mid``, ``abort_repair_reset``, ``reset_meet``
     - small
   * - ``rst_n`` in a pass, after the last slot, in an abort's drain and in *E* - 1
       of a repair session
     - ``reset_mid``, ``reset_drain``, ``reset_meet``, ``reset_commit``
     - small, multi3
   * - An APB access in the first cycle after each reset
     - ``reset_access``, ``reset_mid``
     - small
   * - Writes refused under ``LOCK`` and while busy, each register read back
       after them, and a W1C meeting its event
     - ``lock``, ``busy_writes``, ``staging_meet``, ``irq_meet``
     - small
   * - ``repair_rst_n`` in *E* - 3, *E* - 2 and *E* - 1 of a repair session,
       with memory 0 committed and with it left alone as unrepairable
     - ``repair_reset_end``
     - small, soc
   * - An abort with a failing read issued in each cycle from *Q* - 3 to
       *Q* + 2, counted or discarded by its read latency
     - ``abort_read``
     - small, soc, multi2
   * - Pops on a full fail log after one to four events dropped for the full
       log, with events taken after each pop, then every entry and
       ``LOG_DROPPED`` read back
     - ``log_full_pop``, ``log_full``
     - small, multi3, soc
   * - A session started with entries left in the fail log, full with drops
       or with its pointers moved by pops
     - ``log_restart``
     - small, soc
   * - ``ALGO``, repair and ``SESSION_CFG`` writes in *R* + 1 of a chained
       ``sm_start``, and repair reads decided in *E* - 1
     - ``chain_writes``, ``commit_read``
     - small, soc
   * - A setup phase in the decision cycle of an open access
     - ``setup_in_access``
     - small, soc
   * - A setup of a register with other refusal rules in the decision cycle of
       a write refused as busy or under ``LOCK``, an accepted write and a read
       while a session runs
     - ``setup_in_session``
     - small, soc
   * - An APB session aborted after an ``sm_start`` ignored as busy, lost to
       the abort in the same cycle, or arbitrated in a drain cycle, with
       ``done`` and ``fail`` in *Q* + 3 + ``MAX_RL``, and an ``sm_start``
       served in that cycle
     - ``missed_abort``, ``abort_start_tie``, ``drain_start``
     - small, soc
   * - Software aborts of ``sm_start`` sessions in a pass, in *R* + 2,
       *R* + 3 and *E* - 1, accepted, refused and in repair mode
     - ``abort_sm_session``
     - small, soc
   * - ``sm_start`` rises and aborts placed at random over sessions, against
       the safety-manager scoreboard
     - ``sm_random``
     - small, soc, multi3
   * - A second abort, an APB start, a W1C of ``ABORT`` and ``rst_n`` in the
       drain of a session that no ``sm_start`` claims
     - ``drain_meet``
     - small, soc

Cover points
~~~~~~~~~~~~

The cover points of the SRAM BIST block are in
``rtl/mbist/checkers/rlb_mbist_*_cover.sv``, one file per unit, bound like the
block's checkers. ``make coverage`` counts them in every build of the top-level
tests.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Event
   * - ``rlb_mbist_ctrl_cover.c_sm_start_beats_apb_start``, ``c_apb_start_busy``,
       ``c_sm_start_busy``, ``c_start_lost_to_abort``
     - starts that meet each other, a busy block or an abort
   * - ``c_sm_start_ties_abort``, ``c_sm_start_in_drain``
     - ``sm_start`` arbitrated with an abort that acts, and in an abort's drain
   * - ``c_idle_abort``, ``c_idle_abort_with_start``
     - abort of an idle block, alone and with a start
   * - ``c_start_in_last_busy_cycle``, ``c_start_as_done_rises``, ``c_start_after_abort``
     - start arbitrated in *E* - 1, in *E*, and in *Q* + 3 + ``MAX_RL``
   * - ``c_abort_in_check``, ``c_abort_before_begin``, ``c_abort_meets_refusal``
     - abort arbitrated in *R* + 2, and in *R* + 3 of an accepted and a refused start
   * - ``c_abort_in_pass``, ``c_abort_after_last_slot``, ``c_abort_between_passes``
     - abort in the slots of a pass, between *Z* and *D*, and in *D* + 1
   * - ``c_abort_in_retest``, ``c_abort_in_later_round``, ``c_abort_in_last_busy_cycle``,
       ``c_abort_during_drain``
     - abort in a retest pass, in round 1 or later, in *E* - 1, and a second abort
       during a drain
   * - ``c_abort_ends_claim``
     - drain end of an abort that raises ``done`` and ``fail`` for the safety
       manager
   * - ``c_cfg_error_mem_select`` to ``c_cfg_error_no_read`` (five points)
     - each ``CFG_ERROR`` cause in a refused start
   * - ``c_gonogo_parallel_end``, ``c_gonogo_serial_end``, ``c_repair_parallel_end``,
       ``c_repair_serial_end``, ``c_fast_row_end``, ``c_sm_missed_end``
     - normal session ends of each kind, with ``FAST_ROW``, and with ``SM_MISSED``
   * - ``c_parallel_pass_of_several``, ``c_analysis_in_later_round``
     - a pass of two or more memories, and an analysis pass in round 1 or later
   * - ``c_mem_clean_after_repair``, ``c_mem_failed``, ``c_mem_not_tested_beside_tested``
     - memory states ``CLEAN`` in a repair session, ``FAILED``, and ``NOT_TESTED``
       beside a tested memory
   * - ``c_mem_repaired_rows_only``, ``c_mem_repaired_ios_only``,
       ``c_mem_repaired_rows_and_ios``, ``c_mem_repaired_after_bad_spare``
     - ``REPAIRED`` with each spare mix, and after a spare was marked bad
   * - ``c_mem_unrepairable``, ``c_mem_retest_failed``
     - the two rejected states
   * - ``c_reset_in_pass``, ``c_reset_after_last_slot``, ``c_reset_in_last_busy_cycle``,
       ``c_reset_meets_commit``, ``c_reset_during_drain``
     - ``rst_n`` falling in a pass, after its last slot, in *E* - 1, at a commit, and
       in an abort's drain
   * - ``rlb_mbist_seq_cover.c_background_solid`` to ``c_background_bit_index``
       (five points)
     - operations under each background kind
   * - ``c_pause_slot``, ``c_descending_operation``, ``c_eighth_operation``
     - a pause slot, a descending operation, and operation 7 of an element
   * - ``c_halt_in_march_element``, ``c_halt_in_pause_element``
     - the abort halt in a March element and in a pause element
   * - ``rlb_mbist_port_cover.c_read_latency_1``, ``c_read_latency_2``
     - reads compared at each read latency
   * - ``c_idle_beyond_own_words``, ``c_flush_with_read_in_flight``
     - a memory idle at steps beyond its words, and an abort discarding reads
   * - ``c_retest_marks_row``, ``c_retest_marks_io``, ``c_retest_marks_nothing``
     - retest fails that mark a spare row, a spare IO, and nothing
   * - ``rlb_mbist_log_cover.c_log_fills``, ``c_drop_when_full``, ``c_drop_same_cycle``
     - the 16th entry taken, an event dropped by a full log, and by a same-cycle fail
   * - ``c_pop_meets_take``, ``c_pop_last_meets_take``, ``c_pop_full_meets_event``,
       ``c_pop_empty``
     - pops that meet a take, with one entry, with the log full, and on an empty log
   * - ``rlb_mbist_bira_cover.c_multibit_word``, ``c_word_needs_row``
     - a fail word of several bits, and of more bits than the spare IOs
   * - ``c_analysis_with_bad_spare``, ``c_analysis_with_no_good_spare``
     - analysis started with fewer good spares than built, and with none
   * - ``c_some_analyzers_failed``, ``c_every_analyzer_failed``
     - analysis with some and with every analyzer failed, on a memory with spares
   * - ``rlb_mbist_regfile_cover.c_repair_reset_busy``, ``c_repair_reset_meets_commit``
     - ``repair_rst_n`` low while busy and at the commit edge
   * - ``c_repair_access_in_reset``, ``c_repair_access_after_reset``, ``c_access_after_reset``
     - a repair register access refused in ``repair_rst_n``, and accesses whose setup
       phase is in the first cycle after ``repair_rst_n`` and after ``rst_n``
   * - ``c_ctrl_write_locked``, ``c_guarded_write_busy``, ``c_irq_clear_meets_event``
     - ``CTRL`` write under ``LOCK``, a staging or repair write while busy, and a W1C
       meeting its event

Mutation testing
~~~~~~~~~~~~~~~~

``dv/tests/cases/mbist_mutants.tsv`` holds the block's rows, drawn by
``scripts/draw_mutants.py --block mbist`` and run by ``scripts/run_mutants.py``
with the block's table and unit folder, half in control logic. Each row is
applied to its own copy of ``rtl/`` under ``build/mbist_mutants/`` and never
to the design. A row whose mutant survives is proved equivalent by eqy
(``dv/mutants/<row>.eqy``) or waived with its reason, at most two.

Formal proofs
~~~~~~~~~~~~~

The block's proofs run with the LBIST proofs in ``make formal``, from reset at
their smallest sizes. They read internal state of the units they name, and the
controller's inputs of the register file are left free, so they prove more
than the controller can ask for.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Proof
     - Property
     - Size and engine
   * - ``mbist_fail_log``
     - every logged event leaves the log in arrival order, none is lost or
       duplicated while the log has room, ``LOG_COUNT`` and ``LOG_DROPPED``
       follow the specification, and the head reads zero while the log is
       empty
     - fail log with two and three memories, k-induction with a base case of
       6 steps
   * - ``mbist_apb``
     - one wait state, ``pslverr`` only with ``pready``, the refusal rules
       with the register map decoded apart from the design, a refused write
       changes nothing and sends no command, and the repair registers change
       only by ``repair_rst_n``, a commit or an accepted write
     - register file with one memory and with two mixed memories,
       k-induction of depth 4
   * - ``mbist_pins``
     - every access falls inside test mode and at least two cycles after
       ``mem_test_en`` rises, test mode lasts until the last read word is
       sampled, an unselected memory never enters test mode, and outside test
       mode the repair outputs equal the repair registers of the cycle before
       and change only with no read in flight, and the end of an abort raises
       ``done`` and ``fail`` when ``SM_SESSION`` or ``SM_MISSED`` is set and
       only then, with either reset falling in any cycle
     - whole top with one 2 x 1 x 4 memory, and with two memories of read
       latency 1 and 2, ``abc pdr``

Each proof was shown to fail on a deliberate fault in a copy of its unit: the
fail log's head taken from the wrong entry, a refusal rule left out of the
register file's guard, and the repair outputs switched on the port's own test
flop instead of the controller's. When ``abc pdr`` fails, sby's conversion of
its trace stops with an error, so ``mbist_pins`` then ends in ERROR with no
trace, and a bounded run of the same harness gives one.

Gate level
~~~~~~~~~~

``make gate-test-mbist_small`` and ``make gate-test-mbist_soc`` run the small
and SoC builds' netlists from ``make synth-mbist_small`` and ``make
synth-mbist_soc`` under the top-level testbench in Verilator, with the tests
``repair_parallel``, ``gonogo_faults`` and ``reset_mid`` (``GATE_MBIST_TESTS``)
and without the bound checkers, whose units the flat netlist no longer has.
Like every Verilator gate-level run, they take the plain flop model of
``dv/gate/rlb_gate_dff.sv`` in place of the platform's UDP model, which
Verilator 5.052 evaluates out of order. In Icarus Verilog, with the platform's
own flop model, each netlist leaves reset from X with every control and repair
output known and at its reset value, and the status registers and the head of
the empty fail log read their specified values while the log entries, which
have no reset, stay unknown. The synthesis document (Gate-level checks) gives
the results and the comparison of the two flop models.


Streaming-scan network
----------------------

The streaming-scan network has its own reference model, testbenches, proofs,
mutant table and make targets, all run by ``make ci`` except the gate-level
checks and the layout. The model and the tests are written from its interface
specification, and neither reads the RTL.

.. list-table::
   :header-rows: 1

   * - Level
     - What it checks
     - Make target
   * - Reference model self-test
     - hand-worked sessions at ``BUS_WIDTH`` 8 with packets of 10, 9 and 8
       bits, every start-check cause, the SN1 to SN5 cases, capture windows
       at equality with drifting slices, aborts, resets and gaps, and 60
       random sessions against a second derivation of the stream
     - ``make ssn-model-test``
   * - Node and repeater testbenches
     - ``rlb_ssn_node`` at bus widths 8, 13, 32 and 64 against a bit-serial
       implementation of the stream, over 144,000 packets per bus width, and
       ``rlb_ssn_hop`` at 0, 1 and 2 stages. Besides random sessions
       (node_stream), the node tests reset the node in mid-stream
       (node_reset) and while no stream runs (node_idle_reset), and send a
       marker of no session while the node waits for its own
       (node_armed_marker)
     - ``make ssn-unit-test``
   * - Top-level tests
     - every core-side pin, ``ssn_out`` and the result ports every cycle
       against the model, and every register read back after each session, in
       the small and SoC builds, a 13-bit bus with two repeater stages on
       every hop (odd), a 64-bit bus (wide) and 16 hosts on a 64-bit bus
       (c16, as the c16 lint build)
     - ``make ssn-top-test``
   * - Bound checkers
     - concurrent assertions of every unit (``rtl/ssn/checkers``), active in
       every simulation
     - (all simulations)
   * - Lint and elaboration
     - Verilator ``-Wall`` and slang on the SoC, small and three corner builds
       (one host on an 8-bit bus, 16 hosts on a 64-bit bus with two repeater
       stages on every hop and lanes of 1 and 32, a 13-bit bus), and Yosys
       elaboration that keeps the hierarchy while reading
     - ``make ssn-lint``, ``make ssn-elab``
   * - Coverage
     - line and branch coverage of ``rtl/ssn`` and the cover points, from the
       top-level tests
     - ``make coverage`` (its ``ssn-coverage`` part)
   * - Formal proofs
     - the failing-compare count, the latency of the repeater stages and the
       node, every bus bit outside the out bits unchanged, every slice bit at
       its place in its slice and on its ``chan_in`` lane, the start check's
       outcome and causes, the abort drain, the capture window, the session
       end and the register file
     - ``make formal`` (the ``ssn_*`` proofs)
   * - Mutants
     - 30 deliberate one-line faults of the block's own draw
     - ``make ssn-mutants``
   * - Gate level
     - the small and SoC builds' netlists under the top-level testbench, and
       reset from X in Icarus Verilog
     - ``make gate-test-ssn_small`` and ``make gate-test-ssn_soc`` (outside
       CI, after ``make synth-ssn_small`` and ``make synth-ssn_soc``)

Reference model
~~~~~~~~~~~~~~~

``dv/ssn/model`` walks the input stream bit by bit for every host, keeps the
packet and slice counters, and schedules each host's events (shift, sample,
compare, insertion, finish, capture window) into per-cycle queues at the
cycles that the specification's Timing section gives. It also holds the start
check, the session, abort and drain cycles, the registers' values cycle by
cycle, and the testbench core model. A core is a set of scan chains of
programmable lengths behind its host's lanes, with a capture function that
mixes every chain bit into the captured state, and an optional stuck flop.
Each host has two cores of the same code, the testbench's, driven by the RTL's
pins, and the model's own, driven by the predicted pins. The model stops with
an error when an active host's core has a chain longer than the session's
``SHIFT_LENGTH``.

Top-level tests
~~~~~~~~~~~~~~~

``dv/tests/cases/ssn_tests.list`` names each test with its build and seed.
Every test builds its streams from random core data and random slice contents
(expected bits from the model's own cores, with random masks), starts the
design's flops from random values and runs with the bound checkers. Apart from
the model, the testbench checks by itself that every bus bit outside the unload
slices leaves the network unchanged after ``NETWORK_LATENCY`` cycles, and that
every slice bit reaches its ``chan_in`` lane exactly once and in order.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - registers
     - the register map, strobes and refusals, with no session run
   * - unload_basic, compare_basic, mixed_modes, one_host
     - sessions in unload and compare mode, both side by side, and every host
       off but one
   * - broadcast_fault, all_fail
     - identical compare-mode cores on one slice with one core faulty, and
       every compare failing, with the first-fail record read back
   * - patterns_one, shift_one, shift_max
     - ``PATTERNS`` 1, ``SHIFT_LENGTH`` 1 and 4,096
   * - window_boundary
     - the capture-window inequality accepted at equality and refused one
       packet below, and 40 patterns at full rate at equality
   * - packet_edges, slice_edges
     - ``PACKET_BITS`` equal to the bus width and at ``MAX_PACKET_BITS``,
       slices at packet bit 0, ending at ``PACKET_BITS``, longer than several
       words, and a word holding the end of one slice and the start of the
       next
   * - valid_random, valid_burst, valid_full, valid_alternate
     - gaps at random, in bursts, none, and in every other cycle, with words
       before ``ssn_active`` and after ``done``
   * - cfg_refused, overlap_order, busy_writes, start_busy
     - every start-check cause, an unload slice overlapping a lower-numbered
       compare host by one bit at either end, configuration writes while busy
       and in a drain, starts while busy, in a drain and with ``ABORT`` in
       one write
   * - masked_mismatch
     - mismatches on masked-out and compared lanes, with the count, the
       first-fail record and the result checked against the model
   * - abort_phases, abort_sweep, restart_same
     - aborts in the load, the capture window, the final unload and the
       trailer, in every cycle of the first network latency after a start, and
       a restart after an aborted load with every mask bit set
   * - reset_mid, reset_apb
     - reset in mid-stream and in the decision and completion cycles of a
       write, then an access and a bus word in the first cycle after it
   * - requests_meet
     - starts, aborts, writes and W1C around cycle *E*
   * - targets
     - the bus rate, the latencies, the shift count and the capture timing,
       printed as ``TARGET`` lines
   * - random, random_long
     - 6 or 40 sessions of random configurations, gaps, masks and aborts,
       with register reads while sessions run
   * - reset_phases
     - ``rst_n`` low for one to three cycles at every cycle listed below and
       in the first, middle and last cycle of an abort's drain, then an access
       (a read, a configuration write, ``START``, a W1C or an ``IRQ_ENABLE``
       write) and a bus word in the first cycle after it, and a full session
   * - abort_meet
     - an abort, alone or written with ``START``, at every cycle listed below,
       then a restart arbitrated in the first idle cycle after the drain
   * - irq_meet
     - a W1C of ``IRQ_STATUS`` with every byte or with byte 0 off, and an
       ``IRQ_ENABLE`` write, one edge before, at and after the ``DONE`` and
       ``FAIL`` events at *E*, the ``ABORT`` event at the end of a drain and
       the ``CFG_ERR`` events at *K*
   * - busy_edges
     - configuration writes, starts and aborts in the last busy and the first
       idle cycle of a refused start (*K* − 1 and *K*), of a drain and of a
       session (*E* − 1 and *E*), a configuration write in *R* + 3, an abort
       after ``done``, and ``CTRL`` writes with byte 0 off
   * - back_to_back
     - starts arbitrated in *E* of the previous session, one field written in
       *E* with the start three cycles later, and new configurations written
       from the first idle cycle after an abort
   * - field_extremes
     - the smallest and the largest legal value of every field together, in
       sessions and beside one refused field, a one-bit slice at the last
       packet bit, ``SHIFT_LENGTH`` 4,096 with ``SETTLE`` 255 and four
       pulses, ``CAPTURE_PACKETS`` 4,095 and 0, and 600 patterns
   * - cfg_fields
     - 200 starts with fields at zero, one, the limit, one past it and the
       largest value the field holds, all at once or one or two in a legal
       setup, refused with exactly the model's causes
   * - broadcast_lanes
     - compare hosts of different lane counts on one slice and on overlapping
       slices, beside an unload host, and ``IN_BITS`` above the narrowest
       host's lanes refused
   * - soak, soak_long
     - 150 or 500 random sessions with shared compare slices, slices that fill
       nearly the whole packet, gaps, masks, aborts, resets, starts arbitrated
       in *E*, refused starts, and starts and configuration writes while busy
   * - apb_stray
     - the register map and mixed sessions with a setup of another access in
       the decision cycle of two accesses in five, which must be ignored
   * - reads_busy
     - every register read at random cycles of running sessions, in the drain
       of an abort and in the check of a refused start, with its value and
       ``pslverr``
   * - cover_abort_drain, cover_reset_drain
     - a second abort and a start in an abort's drain, and a reset in a drain
       followed by an access and a bus word in the first cycle after it
   * - cover_setup_in_access
     - ``penable`` dropped in the decision cycle of an open access with a write
       of other data to ``SHIFT_LENGTH``, which the read-back must show
       changed nothing
   * - stray_in_check
     - a setup of another access in the decision cycle of an access decided
       in each cycle from *R* + 3 to *K* + 1 of a start, whose configuration
       the check refuses in three rounds of four. The setup is a
       ``CTRL`` write of ``START``, ``ABORT`` or both, a ``PATTERNS`` write
       that would let the check pass, a W1C of every ``IRQ_STATUS`` bit, an
       ``IRQ_ENABLE`` write or a read, and about half of them are held
       through the completion cycle. The open access is a read, a
       configuration write, a W1C, an ``IRQ_ENABLE`` write or an abort.
   * - patterns_long
     - 70,000 patterns of one shift at full rate with only the last compare
       failing, so that ``PROGRESS`` and ``FIRST_PATTERN`` pass
       2\ :sup:`16`, then 4,100 patterns of three shifts with random gaps and
       masks, on the small build

reset_phases, abort_meet, irq_meet and busy_edges first run a reference session
at full rate, whose timeline then repeats exactly from any request cycle *R*.
They place their requests one cycle before, at and after each of these cycles:
the start's setup, decision and arbitration cycles, *R* + 2, *K*, *A*, word 0,
*E* and *E* + ``NETWORK_LATENCY`` / 2, and for the two lowest and the two
highest active hosts the first shift, the last shift of the first load, the
first capture pulse, the rise of ``scan_en`` after it, the first final unload
shift, the cycle in which the host sees its trailer word and the cycle in
which ``FINISHED`` is set. An abort cannot be placed before *R* + 3 (Known
issues, Streaming-scan network).

Coverage
~~~~~~~~

Coverage is collected as for the other two blocks. Every top-level testbench
build of ``make test`` (``SSN_TB_BUILDS`` in ``dv/ssn/tb/tb.mk``) is built with
``--coverage-line`` and ``--coverage-user``, and every listed test run writes
its own data file, named after its check, to ``build/coverage/ssn/data``.
``make coverage`` measures the block in its ``ssn-coverage`` part and runs no
test. It needs a data file for every listed run that is not marked ``known``.
``scripts/coverage_report.py`` reports the files of ``rtl/ssn`` (``--rtl
rtl/ssn``) with the exclusions of ``dv/coverage/ssn_exclusions.tsv``, the same
90% limit for lines and branches, and the cover points of
``rtl/ssn/checkers``, whose line coverage ``dv/coverage/coverage.vlt`` turns
off. The check fails when a data file is missing, when the register file,
controller, node, scan unit or repeater stages have no records, or for the
reasons given for the LBIST block. ``build/coverage/ssn/report.txt`` gives
every count and ``build/coverage/ssn/unhit.txt`` every unhit line and arm.

The node and repeater testbenches are built without coverage and leave no
data. The top-level runs alone reach every line and branch of
``rlb_ssn_node`` and ``rlb_ssn_hop``, and instrumented builds of the seven unit
configurations with their 144,000-packet runs would lengthen CI.

The three exclusions cover code that cannot run in the block:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``default`` arm of the state register in ``rlb_ssn_ctrl``
     - the register only ever loads one of its five named states
   * - ``default`` arm of the capture-window state in ``rlb_ssn_scan``
     - all four encodings of the two-bit state are named
   * - ``host_build_word`` in ``rlb_ssn_regfile``
     - a constant function, called at elaboration only

Measured by ``make ssn-top-test`` followed by ``make ssn-coverage``, which
``make test`` and ``make coverage`` run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rlb_ssn_ctrl``
     - 184 of 184 (100.0%)
     - 212 of 212 (100.0%)
   * - ``rlb_ssn_hop``
     - 13 of 13 (100.0%)
     - 15 of 15 (100.0%)
   * - ``rlb_ssn_node``
     - 177 of 177 (100.0%)
     - 203 of 203 (100.0%)
   * - ``rlb_ssn_regfile``
     - 148 of 148 (100.0%)
     - 172 of 172 (100.0%)
   * - ``rlb_ssn_scan``
     - 131 of 131 (100.0%)
     - 152 of 153 (99.3%)
   * - Total
     - 653 of 653 (100.0%)
     - 754 of 755 (99.9%)

Continuous assignments without a conditional operator have no count, so
``rlb_ssn_host`` and ``rlb_ssn_top`` have no records, and the line figure
covers procedural code and conditional assignments only. Every one of the 85
cover points is hit, from the 180 runs of the list that are not marked
``known``. The one unhit branch arm is the hold of the failing-compare
count at 0xFFFF_FFFF (the ``else`` of ``if (fail_count_q != '1)``), which
needs 2\ :sup:`32` failing compares. ``make formal-ssn_count`` proves it
(Known issues, Streaming-scan network).

Coverage makes the tests slower and their builds longer. The small and SoC
rows of the test list were run one at a time with binaries built by ``make
build/ssn_tb/<build>/Vtb_ssn_top``, once as is and once under ``COVERAGE=0``,
alternating for six rounds on the same machine while a layout ran beside
them. The table gives the mean wall time of a round:

.. list-table::
   :header-rows: 1

   * - Build
     - Runs
     - Without coverage
     - With coverage
     - Ratio
   * - small
     - 53
     - 2.77 s
     - 5.07 s
     - 1.83
   * - SoC
     - 29
     - 3.07 s
     - 5.27 s
     - 1.72

The CPU time grows by the same factors (1.80 and 1.79). The builds of the
small testbench ran beside the layout in 109 s and 183 s with coverage and in
139 s and 125 s without, so the load hides the cost of the instrumented
build. In ``make ci`` the five coverage builds and the runs share the job
slots of the other checks, and each run starts as soon as its build is done.

Cover points
~~~~~~~~~~~~

The cover points are in ``rtl/ssn/checkers/rlb_ssn_*_cover.sv``, one file per
unit that sees the event, bound like the checkers and listed in
``rtl/ssn/checkers/rlb_ssn_checkers.f``. The points of the node and scan unit
are bound to every host, and their hits are summed over the hosts, builds and
tests. The points of a session end (``finish`` or ``finish_done``) count only
sessions that ran to their end.

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Cover point
     - Event
     - Hits
   * - ``rlb_ssn_ctrl_cover.c_cfg_error_no_host`` to ``c_cfg_error_mode`` (11
       points)
     - each ``CFG_ERROR`` cause, bits 0 to 10, in a refused start
     - 176, 579, 352, 502, 421, 639, 512, 404, 568, 262, 292
   * - ``c_window_at_equality``, ``c_window_refused_alone``
     - a start accepted with (``C`` + 1) · ``PACKET_BITS`` equal to ``WINDOW``
       · ``BW``, and one refused for the window alone
     - 668, 132
   * - ``c_unload_session_end``, ``c_compare_session_end``,
       ``c_mixed_session_end``, ``c_off_host_beside_active``
     - sessions ending with every active host in unload mode, in compare mode,
       in both, and with a host off
     - 979, 872, 2158, 2184
   * - ``c_broadcast_session_end``, ``c_compare_overlap_end``
     - sessions ending with two compare slices that coincide, and that overlap
       in part
     - 29, 170
   * - ``c_session_pass``, ``c_session_fail``
     - sessions ending with ``pass`` and with ``fail``
     - 3735, 274
   * - ``c_start_busy``, ``c_start_in_drain``, ``c_start_with_abort_busy``,
       ``c_start_with_abort_idle``
     - starts ignored while busy and in a drain, and ``START`` with ``ABORT``
       on a busy and an idle block
     - 440, 50, 338, 6
   * - ``c_start_in_last_busy_cycle``, ``c_start_as_done_rises``,
       ``c_start_after_drain``
     - starts arbitrated in *E* − 1, in *E*, and in the first cycle after a
       drain
     - 3, 375, 311
   * - ``c_abort_in_check``, ``c_abort_meets_decision``,
       ``c_abort_meets_refusal``, ``c_abort_in_settle``
     - aborts arbitrated during the check, in *K* − 1, in *K* − 1 of a refused
       start, and between *B* and *A*
     - 15, 13, 5, 18
   * - ``c_abort_marker_in_flight``, ``c_abort_in_last_busy_cycle``,
       ``c_abort_as_done_rises``
     - aborts while the marker is still in the network, in *E* − 1, and in *E*
     - 430, 13, 9
   * - ``c_abort_during_drain``, ``c_idle_abort``
     - a second abort during a drain, and an abort of an idle block
     - 8, 24
   * - ``c_reset_in_run``, ``c_reset_during_drain``
     - ``rst_n`` falling in a session and during a drain
     - 537, 20
   * - ``rlb_ssn_node_cover.c_packet_equals_bus``, ``c_packet_at_max``
     - sessions ending with ``PACKET_BITS`` equal to ``BW`` and to
       ``MAX_PACKET_BITS``
     - 1063, 41
   * - ``c_slice_at_packet_start``, ``c_slice_at_packet_end``,
       ``c_slice_longer_than_word``
     - sessions ending with a slice at packet bit 0, ending at ``PACKET_BITS``,
       and longer than a word
     - 1401, 129, 585
   * - ``c_two_runs_in_word``, ``c_complete_in_run_b``, ``c_word_inside_slice``
     - a word that ends one slice and starts the next, a slice completed by run
       B, and a word wholly inside a slice
     - 28293, 141649, 59216
   * - ``c_insert_two_runs``, ``c_insert_previous_sample``
     - out bits inserted into both runs of a word, and from the shift before
     - 2718, 211018
   * - ``c_marker_on_idle_slot``, ``c_gap_in_session``, ``c_gap_run``
     - the marker on a slot with ``ssn_in_valid`` low, a gap after word 0, and
       two idle slots in a row
     - 3879, 396725, 98263
   * - ``c_abort_before_word_0``, ``c_abort_in_first_load``,
       ``c_abort_in_later_load``, ``c_abort_in_capture_packets``,
       ``c_abort_in_final_unload``, ``c_abort_in_trailer``
     - aborts before word 0, in the first and a later load, in capture packets,
       in the final unload and at the trailer
     - 1520, 482, 427, 716, 285, 55
   * - ``rlb_ssn_scan_cover.c_unload_host_finished``,
       ``c_compare_host_finished``
     - hosts finishing in unload and in compare mode
     - 6601, 6875
   * - ``c_shift_length_one``, ``c_shift_length_max``, ``c_patterns_one``
     - hosts finishing with ``SHIFT_LENGTH`` 1 and 4,096, and ``PATTERNS`` 1
     - 409, 11, 1230
   * - ``c_pulses_1``, ``c_pulses_2``, ``c_pulses_3``, ``c_pulses_4``,
       ``c_settle_one``
     - capture windows with 1 to 4 pulses, and with ``SETTLE`` 1
     - 13256, 20259, 6308, 6032, 10020
   * - ``c_shift_back_to_back``, ``c_shift_at_window_end``
     - shifts in consecutive cycles, and a shift exactly ``SETTLE`` cycles
       after ``scan_en`` rose at the end of a capture window
     - 148090, 14092
   * - ``c_compare_pass``, ``c_first_fail``, ``c_fail_count_step``,
       ``c_masked_mismatch``
     - compares that pass, fail first, fail again, and differ on masked lanes
       only
     - 130543, 413, 4324, 1707
   * - ``c_abort_in_capture_window``
     - an abort inside a capture window
     - 469
   * - ``rlb_ssn_regfile_cover.c_config_write_busy``,
       ``c_partial_strobe_write``, ``c_unmapped_access``
     - configuration writes refused while busy, writes with some strobes low,
       and unmapped accesses
     - 927, 187, 5157
   * - ``c_result_read_busy``, ``c_status_read_busy``
     - result and ``STATUS`` reads while busy
     - 8127, 108
   * - ``c_irq_clear_meets_event``
     - a W1C that meets an event on the same bit
     - 19
   * - ``c_setup_in_access``
     - a setup phase in the decision cycle of an open access
     - 531
   * - ``c_reset_in_write_decision``, ``c_reset_in_write_completion``,
       ``c_access_after_reset``
     - ``rst_n`` low in the decision and the completion cycle of a write, and
       an access whose setup phase is the first cycle after a reset
     - 14, 14, 749

Formal proofs
~~~~~~~~~~~~~

Each proof runs in ``make formal`` at small sizes, with its inputs held to
their contract by assumptions, and ``make formal-NAME`` runs one (for example
``make formal-ssn_stream``). Every proof takes one unit except ``ssn_network``,
which takes the controller with whole hosts. Every proof is unbounded. smtbmc
proves the first five and ``ssn_network`` by k-induction, with Yices, except
``ssn_stream`` and ``ssn_network``, which take Bitwuzla because Yices needs
more than three minutes for one of their tasks. Their induction length covers
the pipeline once the harness's lemmas tie the counters and position registers
to the harness's own. ``ssn_done`` and ``ssn_regfile`` are proved by abc pdr,
which needs neither an induction length nor lemmas, and each also has a cover
task that reaches the cases it proves. The count and repeater proofs start
from any value of every register. The others start from a reset in the first
cycle and take free reset, configuration and request inputs after it, and the
data flops without reset start from any value. The times in brackets are those
of ``make formal-NAME`` in one run of seven proofs side by side (``make -j7``)
while the machine ran other jobs, except those of ``ssn_stream``, ``ssn_ctrl``
and ``ssn_network``, each from a run of that proof alone beside other jobs.

.. list-table::
   :header-rows: 1
   :widths: 14 40 26 20

   * - Proof
     - Property
     - Unit, size and induction length
     - Bound assertions
   * - ``ssn_count``
     - between two cycles without reset or clear the failing-compare count
       never decreases, grows by at most one, and stays at 0xFFFF_FFFF once
       there, and a cover task reaches the maximum
     - ``rlb_ssn_scan``, two lanes, 4 (10 s)
     - ``a_count_monotonic``, ``a_count_step``, ``a_count_saturates``
   * - ``ssn_hop``
     - valid and marker leave exactly ``STAGES`` cycles after they enter, a
       valid word's data unchanged, and the valid and marker of a word in a
       reset cycle lost
     - ``rlb_ssn_hop``, 8-bit bus, 0, 1 and 2 stages, 4 (9 s)
     - ``a_latency``, ``a_data``
   * - ``ssn_stream``
     - valid and marker leave 4 cycles after they enter. Every bit of a valid
       word leaves unchanged except the out bits of a shift-type packet in an
       unload slice, so capture packets and the bits after the trailer's
       slice pass unchanged. No bit of a word seen in or after the cycle
       before an abort request changes. The node stays armed and takes
       exactly the valid words from the marker to the word that holds the
       last bit of the trailer's slice. It hands over a slice exactly after
       the word that holds its last bit, with the kind and ``last_shift`` of
       its packet, and a picked bit of the stream reaches its own slice bit.
       The harness finds each bit's packet, the packet kinds and the session
       end from its own count of words and packets, for any legal
       ``PACKET_BITS``, ``SHIFT_LENGTH``, ``CAPTURE_PACKETS`` and
       ``PATTERNS``
     - ``rlb_ssn_node`` on an 8-bit bus with ``MAX_PACKET_BITS`` 16 and 2/2
       lanes, and on a 9-bit bus with ``MAX_PACKET_BITS`` 20 and 3/1 lanes,
       Bitwuzla, 6 (98 s)
     - ``a_valid_latency``, ``a_marker_latency``, ``a_outside_unchanged``,
       ``a_abort_words``, ``a_take_rule``, ``a_slice_at_end``,
       ``a_slice_kind``, ``a_slice_bits``
   * - ``ssn_scan``
     - one shift for every shift slice, with the slice's ``IN`` bits on
       ``chan_in`` and the lanes from ``IN_BITS`` up low, ``chan_in`` held
       between shifts and zero after a start, the capture window of the
       specification cycle by cycle (``scan_en`` low exactly ``SETTLE``
       cycles before the first pulse, ``CAPTURE_PULSES`` pulses, one idle
       cycle, then ``SETTLE`` cycles of ``scan_en`` high without a shift), no
       capture pulse while ``scan_en`` is high, ``FINISHED`` and the fall of
       ``scan_en`` three cycles after the trailer's slice, and every core-side
       output idle after an abort and outside a session
     - ``rlb_ssn_scan``, 2/2 and 3/1 lanes, any ``SETTLE`` and
       ``CAPTURE_PULSES``, 8 (24 s)
     - ``a_shift_per_slice``, ``a_shift_only_after_slice``,
       ``a_chan_in_slice``, ``a_chan_in_holds``, ``a_start``,
       ``a_settle_before_capture``, ``a_pulse_count``,
       ``a_scan_en_after_capture``, ``a_window_start``, ``a_shift_scan_en``,
       ``a_capture_scan_en``, ``a_finished_after_trailer``,
       ``a_abort_core``, ``a_idle_outside_session``
   * - ``ssn_ctrl``
     - a start is accepted only while idle, decided in cycle *K* − 1 unless an
       abort comes first, launched exactly when every start-check cause is
       clear (so no unload slice overlaps another active slice and every
       slice ends inside the packet), and refused with ``CFG_ERROR`` equal to
       the causes recomputed by the harness, and an abort that acts stops the
       session at once, keeps ``ssn_active``, ``done`` and every new start
       away for ``NETWORK_LATENCY`` cycles and then sets ``ABORTED`` and its
       event
     - ``rlb_ssn_ctrl`` with two and with three hosts on an 8-bit bus and
       ``MAX_PACKET_BITS`` 16, every configuration field at its full width,
       8 (67 s in a run of this proof alone)
     - ``a_start_only_idle``, ``a_decide_in_time``, ``a_launch_after_check``,
       ``a_refuse_after_check``, ``a_launch_legal``, ``a_refusal_causes``,
       ``a_refusal``, ``a_abort_strobe``, ``a_drain_length``,
       ``a_drain_no_start``, ``a_abort_event``
   * - ``ssn_done``
     - in a cycle *F* in which ``ssn_active`` is high, every active host's
       ``FINISHED`` is set and no abort acts, the controller raises the
       ``DONE`` event, and the ``FAIL`` event exactly when a host in compare
       mode has ``FAIL`` set, and in *F* + 1 ``done`` is high with ``pass``
       or ``fail`` from those hosts while ``ssn_active``, ``BUSY`` and
       ``STATUS.ACTIVE`` are low. Before *F*, ``ssn_active`` and ``BUSY``
       stay high and ``done`` low, ``done`` rises only at a session end or a
       refusal, and ``done``, ``pass`` and ``fail`` hold until a start is
       accepted
     - ``rlb_ssn_ctrl`` with two and with three hosts on an 8-bit bus and
       ``MAX_PACKET_BITS`` 16, ``FINISHED`` set only while ``ssn_active`` is
       high and cleared at a start, ``FAIL`` free, abc pdr (54 s)
     - ``a_end_event``, ``a_done_all_finished``, ``a_session_result``,
       ``a_end_when_finished``, ``a_end_result``, ``a_active_until_end``,
       ``a_active_while_busy``, ``a_active_done_exclusive``,
       ``a_event_before_done``, ``a_result_held``
   * - ``ssn_regfile``
     - every staged register, its shadow, ``IRQ_ENABLE`` and ``IRQ_STATUS``
       equal a model written from the register table. An accepted write
       changes only the strobed bytes of its own register, and a refused
       write or a read changes nothing. An event on an ``IRQ_STATUS`` bit
       wins over a W1C of that bit at the same edge. ``pready`` follows each
       decision cycle by one cycle, with ``pslverr`` exactly when the access
       is unmapped or a configuration write while ``BUSY`` is high. A read
       returns the register's value in its decision cycle and ``prdata`` is
       zero otherwise. START and ABORT reach the controller only from an
       accepted ``CTRL`` write with their bit written as one, and ``irq``
       follows ``IRQ_STATUS & IRQ_ENABLE`` by one cycle
     - ``rlb_ssn_regfile`` of the small build and of a 13-bit bus with three
       hosts of 1/32, 32/1 and 5/7 lanes, APB inputs free in every cycle,
       controller side free, abc pdr (64 s)
     - ``a_staging_model``, ``a_shadow_model``, ``a_host_staging_model``,
       ``a_host_shadow_model``, ``a_irq_enable_model``,
       ``a_irq_status_model``, ``a_read_data``, ``a_command_bits``, and in
       ``rlb_ssn_apb_checker`` ``s_one_wait_state``, ``s_ready_after_wait``,
       ``s_error_with_ready``, ``r_unmapped_refused``,
       ``r_busy_write_refused``, ``r_mapped_read_accepted``,
       ``r_mapped_write_accepted``, ``r_rdata_zero_idle``,
       ``r_command_in_decision``, ``r_start_forwarded``,
       ``r_abort_forwarded`` and ``r_irq_follows_status``
   * - ``ssn_network``
     - let *c* be the cycle in which the word that completes the trailer's
       slice of the last active host *h* to finish enters ``ssn_in``. Unless
       an abort acts first, ``done`` rises and ``ssn_active`` falls in cycle
       *c* + D(*h*) + 5 and no earlier, and ``ssn_active`` falls at no other
       time except after an acting abort. No ``shift_en`` or ``capture_en``
       pulse comes while ``ssn_active`` is low. After an acting abort every
       ``scan_en``, ``shift_en`` and ``capture_en`` stays low until the next
       accepted start, and ``BUSY`` stays high until cycle *Q* + 2 +
       ``NETWORK_LATENCY`` and falls then. The harness finds the trailer's
       word from its own count of the stream's packets, with
       ``ssn_in_valid`` free in every cycle. A cover task reaches a session
       end and the end of an abort's drain
     - the controller, the input stage and the real host and repeater units,
       connected as in ``rlb_ssn_top``: one host of 1/1 lanes (``hosts1``),
       or two such hosts with one repeater stage after the first
       (``hosts2``). 8-bit bus, ``MAX_PACKET_BITS`` 16, ``PATTERNS`` and
       ``SHIFT_LENGTH`` up to 3, ``CAPTURE_PACKETS`` up to 7, ``SETTLE`` up
       to 3, every other field free within the start check. Induction length
       8 for ``hosts1`` and 10 for ``hosts2`` (28 s and 125 s, 126 s in
       all with the cover task)
     - in ``rlb_ssn_network_checker``: ``a_end_on_time``,
       ``a_end_not_early``, ``a_active_until_end``, ``a_shift_in_session``,
       ``a_capture_in_session``, ``a_halted_core``, and ``a_drain_length``
       of the controller checker

Together, ``ssn_ctrl`` and ``ssn_stream`` give the block's exclusive ownership
of the out bits. A session runs only when no unload slice overlaps another
active slice, and a node changes no bit outside its own out bits.

Three proofs give the abort bound of the specification. Every core-side output
is idle from cycle *Q* + 2 (``ssn_scan``), no word that a host sees from
*Q* − 1 on changes (``ssn_stream``), and ``ssn_active`` is low from *Q* + 2
and the block idle after a drain of ``NETWORK_LATENCY`` cycles (``ssn_ctrl``).
``ssn_network`` proves the core-side part and the drain again across a whole
network.

The end of a session follows from four proofs. A host hands over its trailer's
slice, marked as the trailer, after the word that holds its last bit
(``ssn_stream``) and sets
``FINISHED`` three cycles later (``ssn_scan``). ``done`` rises, and
``ssn_active`` and ``BUSY`` fall, one cycle after the last active host's
``FINISHED`` (``ssn_done``), which is cycle *W* + 5, where *W* is the cycle in
which the last host to finish sees the word that completes its trailer.
``IRQ_STATUS.DONE`` is set in that same cycle, and ``irq`` one cycle later
when it is enabled (``ssn_regfile``).
``ssn_network`` proves the same bound across the whole path, from the cycle
*c* in which that word enters ``ssn_in``: *W* is *c* + D(*h*), so ``done``
rises in cycle *c* + D(*h*) + 5.
Its lemmas tie each node's position and packet counters and each scan unit's
session state to the harness's own place of the word that the host sees, and
each open capture window to the stream. While a window is open, the last bit
of the next shift-type slice lies more than (*L* − 1) · ``BUS_WIDTH`` stream
bits ahead of the host's next word, where *L* is the number of cycles left in
the window. The start check's capture-window inequality makes this hold when
the window opens, which is how the proof shows that no capture pulse falls
outside a session.

The proofs leave these to the top-level tests:

* ``ssn_stream`` proves which bits a node may change, not the values of the
  out bits. Zero out bits in shift-type packets 0 to ``S`` depend on the scan
  unit, and the later ones are the core's samples. ``a_outside_unchanged``
  and ``a_out_bits_source`` check them in simulation only (Assertions in
  simulation).
* ``ssn_ctrl`` and ``ssn_done`` take every configuration field at its full
  width, so the capture-window cause is proved for packets of up to 8,191
  bits in the register and up to 4,095 capture packets. The harness of
  ``ssn_ctrl`` registers the product ``CAPTURE_PACKETS`` · ``PACKET_BITS`` in
  the first cycle of the check, where the controller takes its own, and Yosys
  maps the two products onto one multiplier cell. The proof therefore checks
  the widths, registers, sum and compare of the rule, and takes the multiply
  itself from Yosys.
* ``ssn_scan`` assumes that no shift slice arrives inside a capture window or
  within ``SETTLE`` cycles of a start, as the specification's capture-window
  inequality promises, and ``ssn_ctrl`` proves only that the start check
  refuses a configuration that breaks the inequality.
* ``ssn_done`` takes ``FINISHED`` and ``FAIL`` of the hosts as free inputs
  within the host contract, and ``ssn_regfile`` takes the controller's
  status, events and ``shadow_load`` as free inputs, so neither proves the
  other side of its interfaces.
* ``ssn_network`` covers whole hosts at its small size only. Its harness
  connects the units as ``rlb_ssn_top`` does but is not the top, so the top's
  own connections rest on the bound checkers and the top-level tests. It
  checks no data bits. Its lemmas read the internal registers of the node,
  the scan unit and the controller, so a new encoding of them needs a harness
  edit.

The harnesses share their common parts as modules of ``dv/formal``.
``ssn_ctrl`` and ``ssn_done`` share the controller under proof and the
assumptions on its shadow configuration (``rlb_ssn_formal_ctrl_unit.sv``,
``rlb_ssn_formal_shadow.sv``). ``ssn_count``, ``ssn_scan`` and ``ssn_stream``
share the session phase with the rules for ``ctl``, and the held shadow and the
start configuration of one host (``rlb_ssn_formal_phase.sv``,
``rlb_ssn_formal_host_shadow.sv``, ``rlb_ssn_formal_host_start.sv``).
``ssn_count`` and ``ssn_scan`` also share the scan unit under proof and the
rules for its slices (``rlb_ssn_formal_scan_unit.sv``,
``rlb_ssn_formal_slices.sv``). ``ssn_network`` takes the same controller
and shadow assumptions as ``ssn_ctrl``.

``ssn_regfile`` and the bound ``rlb_ssn_regfile_checker`` take the same
register model, ``rtl/ssn/checkers/rlb_ssn_regfile_model.sv``, so the proof
and the top-level tests compare the register file with one model.

The proofs were shown to fail on the faults below. These are deliberate test
bugs, each planted in a copy of the RTL under ``build/`` and never in the
design.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Proof
     - Deliberate test fault
     - Result
   * - ``ssn_hop``
     - the second stage's valid taken from the input instead of the first
       stage
     - FAIL, ``stage_valid`` in the base case with two stages
   * - ``ssn_stream``
     - run B of an insertion one bit too long (``<=`` for ``<``)
     - UNKNOWN (induction fails on ``outside_unchanged``), and a bounded run
       of depth 16 fails ``outside_unchanged`` with a trace
   * - ``ssn_stream``
     - run B's bits kept in a slice that run A completes
     - UNKNOWN (induction fails on ``slice_taken``), and a bounded run of
       depth 16 fails ``slice_taken`` with a trace
   * - ``ssn_stream``
     - out bits inserted into capture packets (the packet kind left out of
       run A's insertion decision)
     - UNKNOWN (induction fails on ``outside_unchanged``), and a bounded run
       of depth 16 fails ``outside_unchanged`` at step 11
   * - ``ssn_stream``
     - the node finishing at the first final unload slice instead of the
       trailer's
     - UNKNOWN (induction fails on ``armed_to_trailer``), and a bounded run
       of depth 16 fails ``armed_to_trailer`` at step 8
   * - ``ssn_stream``
     - the trailer's slice handed over as a shift slice
     - UNKNOWN (induction fails on ``slice_kind``), and a bounded run of
       depth 16 fails ``slice_kind`` at step 9
   * - ``ssn_ctrl``
     - the overlap compare of the host under test one bit short
     - FAIL, ``start_outcome`` and ``refuse_outcome`` in the base case
   * - ``ssn_ctrl``
     - the drain one cycle short
     - FAIL, ``lemma_drain_count`` in the base case, and a bounded run of
       the two-host harness without that lemma fails ``drain_event`` with a
       trace
   * - ``ssn_scan``
     - the settle count one cycle short
     - UNKNOWN (induction fails on ``capture_window``), and a bounded run of
       depth 16 fails ``capture_window`` with a trace
   * - ``ssn_scan``
     - ``chan_in`` loaded without the ``IN_BITS`` lane mask
     - FAIL, ``chan_in_slice`` in the base case
   * - ``ssn_done``
     - the last host's ``FINISHED`` left out of the end condition
     - FAIL, ``active_until_end`` and ``done_only_at_end`` at step 9
   * - ``ssn_done``
     - ``FAIL`` of an unload host counted in the session result
     - FAIL, ``end_fail_event`` at step 9
   * - ``ssn_done``
     - ``ssn_active`` kept high at the session end
     - FAIL, ``busy_in_session`` and ``end_result`` at step 10
   * - ``ssn_regfile``
     - ``HOST_OFFSET`` left out of the configuration registers refused while
       busy
     - FAIL, ``error_rule`` at step 3
   * - ``ssn_regfile``
     - a W1C of ``IRQ_STATUS`` applied after the events, so that it wins
     - FAIL, ``irq_status_model`` at step 3
   * - ``ssn_regfile``
     - a read of ``IRQ_STATUS`` clearing the bits of its stale write data
     - FAIL, ``irq_status_model`` at step 3
   * - ``ssn_regfile``
     - ``pslverr`` raised by a refusal outside a decision cycle
     - FAIL, ``error_rule`` at step 2
   * - ``ssn_ctrl``
     - the capture-window product one bit narrower than its two factors
       (``PRODUCT_WIDTH`` 24 instead of 26)
     - FAIL, ``refuse_causes`` at step 7 of the two-host task. The same
       fault passes the former harness, which kept packets under 32 bits
   * - ``ssn_network``
     - ``FINISHED`` one cycle late
     - UNKNOWN (induction fails on ``lemma_finished``), and a bounded run of
       depth 24 without the lemmas fails ``end_on_time`` at step 19
   * - ``ssn_network``
     - a slice handed to the scan unit in the abort cycle still shifts
     - UNKNOWN (induction fails on ``halted_core`` and
       ``shift_in_session``), and a bounded run of depth 24 fails both at
       step 10
   * - ``ssn_network``
     - ``scan_en`` and the capture window kept through an abort
     - FAIL, ``halted_core`` at step 7, and a bounded run of depth 24
       without the lemmas and ``halted_core`` fails ``capture_in_session`` at
       step 12
   * - ``ssn_network``
     - the last host's ``FINISHED`` left out of the controller's end
       condition
     - FAIL, ``end_not_early`` and ``active_until_end`` at step 9 of
       ``hosts2``

The last three ``ssn_stream`` faults pass a harness that takes the session end
from the node and ignores the packet kind. All five ``ssn_stream`` faults were
run against the harness in its present form.

A proof whose induction fails ends in UNKNOWN, which ``make formal`` counts as
a failure like FAIL. The base case runs only as many steps as the induction
length, too few for a session to reach a capture window or the end of an
insertion, so those faults were shown with a trace by a bounded run of the same
harness. abc pdr finds a counterexample at any depth, so the faults of
``ssn_done`` and ``ssn_regfile`` fail in the proof itself, and the steps above
are those of the two-host and the small task. Their three-host and 13-bit tasks
ended in ERROR on every fault, because sby's conversion of the pdr trace stops
with an error there, as it does for ``mbist_pins``. ``make formal`` counts
ERROR as a failure.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The bound checkers hold the assertions named in the proof table and run in
every simulation. The node checker counts the packet position, pattern and
kind of every word with its own flops from ``ctl.start`` and the marker, so
``a_take_rule`` and ``a_outside_unchanged`` follow the specification's
alignment rule and let a host change only the out bits of its slice in
shift-type packets. ``a_outside_unchanged`` also requires the out bits of
shift-type packets 0 to ``S`` to leave as zero. ``a_out_bits_source``
requires every later out bit to equal the scan unit's ``out_bits``, or
``out_bits_prev`` in the word that completes its slice when that completion
starts a shift, as the design's node contract says. ``a_slice_kind`` checks
the kind and ``last_shift`` of every slice handed over. The repeater checker
compares each hop's ports with its own delay line of ``STAGES`` cycles, at
every stage count, and also runs in the repeater's unit testbench. The top
checker (``rlb_ssn_top_checker``) takes every hop's stage count from the
top's ``HOP_STAGES`` instead and computes the delays ``D(h)`` of the
interface specification itself. ``a_host_arrival`` checks that host *h* sees
every valid and marker ``D(h)`` cycles after the input,
``a_network_latency`` that ``ssn_out_valid`` follows ``ssn_in_valid`` by
``NETWORK_LATENCY`` cycles, and ``a_hop_data`` that a valid word crosses each
hop unchanged in that hop's stage count. The APB checker keeps its own
model of the decision cycles and its own copy of each access's request, so a
setup phase in the decision cycle of an open access starts no access for it.
Each of the 20 properties changed to use that model fired on a deliberate
test fault in a copy of the register file or of the testbench APB master, in a
one-off run on the small build outside CI.

The bound assertions of the proof table fired on the faults below, each in
one top-level test of the small build, seed 1. These are deliberate test bugs.
They were planted in copies of the RTL under ``build/``, each behind a plusarg
of its copy only, and each copy was built once with the checkers and passes
unload_basic and abort_phases with no plusarg. The rows of
``a_outside_unchanged``, ``a_take_rule`` and the repeater checker were run
against those checkers in the form described above. The rows from the last
host's ``FINISHED`` on ran with ``+verilator+error+limit+50``, so they list
every assertion that fired and not only the first.

.. list-table::
   :header-rows: 1
   :widths: 44 22 34

   * - Deliberate test fault
     - Test
     - Assertions that fired
   * - hop without stages drops the marker
     - unload_basic
     - ``a_latency``
   * - input stage drops valid, or inverts bit 0 of the data
     - unload_basic
     - ``a_latency``, ``a_data``
   * - input stage keeps its valid through a reset
     - reset_mid
     - ``a_latency``
   * - node sends valid or marker after three cycles
     - unload_basic
     - ``a_valid_latency``, ``a_marker_latency``
   * - run B of an insertion one bit too long
     - mixed_modes
     - ``a_outside_unchanged``
   * - out bits inserted into capture packets
     - unload_basic
     - ``a_outside_unchanged``
   * - out bits inserted into the packet after the trailer, in the trailer's
       last word
     - soak
     - ``a_outside_unchanged``
   * - insertion decisions kept through an abort
     - abort_phases
     - ``a_abort_words``
   * - node takes words before the marker
     - unload_basic
     - ``a_take_rule``
   * - node stays armed after the trailer's slice
     - unload_basic
     - ``a_take_rule``, ``a_slice_at_end``, ``a_slice_bits``
   * - slices completed in run B never handed over
     - compare_basic
     - ``a_slice_at_end``
   * - run A funnelled one bit off
     - unload_basic
     - ``a_slice_bits``
   * - settle count one cycle short
     - unload_basic
     - ``a_settle_before_capture``
   * - ``scan_en`` raised with the first capture pulse
     - unload_basic
     - ``a_capture_scan_en``, ``a_scan_en_after_capture``
   * - one capture pulse short
     - unload_basic
     - ``a_pulse_count``
   * - ``scan_en`` never rises after the pulses
     - unload_basic
     - ``a_scan_en_after_capture``, ``a_shift_scan_en``
   * - capture window not started after the last shift of a load
     - unload_basic
     - ``a_window_start``
   * - shift of the last load packet dropped
     - unload_basic
     - ``a_shift_per_slice``
   * - extra shift for the trailer
     - unload_basic
     - ``a_shift_only_after_slice``
   * - lane 0 of ``chan_in`` inverted at a shift
     - unload_basic
     - ``a_chan_in_slice``
   * - ``chan_in`` inverted at the start of a capture window
     - unload_basic
     - ``a_chan_in_holds``
   * - ``scan_en`` and the window kept through an abort
     - abort_phases
     - ``a_abort_core``, ``a_idle_outside_session``
   * - ``chan_in`` not zeroed at a start
     - unload_basic
     - ``a_start``
   * - ``FINISHED`` one cycle early
     - unload_basic
     - ``a_finished_after_trailer``
   * - start accepted while busy
     - abort_sweep
     - ``a_start_only_idle``
   * - start accepted during the abort drain
     - abort_sweep
     - ``a_drain_no_start``
   * - decision one cycle late
     - unload_basic
     - ``a_decide_in_time``, ``a_launch_after_check``
   * - ignored start raises the refusal event
     - abort_sweep
     - ``a_refuse_after_check``
   * - overlap compare one bit short
     - cfg_refused
     - ``a_launch_legal``
   * - ``CFG_ERROR`` bits rotated by one
     - cfg_refused
     - ``a_refusal_causes``
   * - refusal without ``fail``
     - cfg_refused
     - ``a_refusal``
   * - abort strobe to the hosts dropped
     - abort_phases
     - ``a_abort_strobe``
   * - drain one cycle short
     - abort_phases
     - ``a_drain_length``
   * - abort event one cycle early
     - abort_phases
     - ``a_abort_event``
   * - the last host's ``FINISHED`` left out of the end condition
     - unload_basic
     - ``a_active_until_end``, ``a_done_all_finished``
   * - ``BUSY`` kept high at the session end
     - unload_basic
     - ``a_end_result``, ``a_done_not_busy``
   * - end event dropped
     - unload_basic
     - ``a_end_event``, ``a_event_before_done``
   * - ``done`` cleared by an abort that finds the block idle
     - requests_meet
     - ``a_result_held``
   * - ``PACKET_BITS`` written while busy
     - busy_writes
     - ``a_staging_model``, ``r_busy_write_refused``,
       ``r_refused_write_quiet``
   * - ``HOST_OFFSET`` written while busy
     - busy_writes
     - ``a_host_staging_model``, ``r_busy_write_refused``,
       ``r_host_staging_write``
   * - session shadow not loaded at a start after a finished session
     - back_to_back
     - ``a_shadow_model``
   * - host shadow not loaded at a start after a finished session
     - back_to_back
     - ``a_host_shadow_model``
   * - W1C of ``IRQ_STATUS`` applied after the events
     - irq_meet
     - ``a_irq_status_model``, ``a_read_data``, ``r_event_wins``
   * - a read of ``IRQ_STATUS`` clearing every bit
     - irq_meet
     - ``a_irq_status_model``
   * - ``IRQ_ENABLE`` written without its strobes
     - registers
     - ``a_irq_enable_model``
   * - ``PATTERNS`` read as ``SHIFT_LENGTH``
     - registers
     - ``a_read_data``
   * - every ``CTRL`` write forwarded as a start
     - abort_phases
     - ``a_command_bits``
   * - ``FINISHED`` one cycle late
     - unload_basic
     - ``a_end_on_time``, ``a_finished_after_trailer``, ``a_scan_en_fall``
   * - ``FINISHED`` one cycle early
     - unload_basic
     - ``a_end_not_early``, ``a_active_until_end``,
       ``a_finished_after_trailer``, ``a_idle_outside_session``,
       ``a_scan_en_fall``
   * - ``ssn_active`` cleared when host 0 finishes
     - unload_basic
     - ``a_active_until_end``, ``a_shift_in_session``,
       ``a_done_all_finished``
   * - a slice handed to the scan unit in the abort cycle still shifts
     - abort_sweep
     - ``a_shift_in_session``, ``a_halted_core``, ``a_abort_core``,
       ``a_idle_outside_session``, ``a_shift_only_after_slice``,
       ``a_shift_scan_en``
   * - ``scan_en`` and the capture window kept through an abort
     - abort_phases
     - ``a_capture_in_session``, ``a_halted_core``, ``a_abort_core``,
       ``a_idle_outside_session``

Of the properties inside a generate loop, ``a_host_staging_model`` and
``a_host_shadow_model`` fired for host 1 only in these runs.

The new properties of the node and top checkers, and the zero rule of
``a_outside_unchanged``, fired on the faults below, with seed 1 and
``+verilator+error+limit+50``. These are deliberate test bugs, each planted
without a plusarg in a copy of the RTL under ``build/`` and run once outside
CI. The node faults ran in the node testbench on the 13-bit bus (bw13).

.. list-table::
   :header-rows: 1
   :widths: 44 22 34

   * - Deliberate test fault
     - Test
     - Assertions that fired
   * - run A of an insertion always from ``out_bits``, never from
       ``out_bits_prev``
     - node_stream (bw13)
     - ``a_out_bits_source``, and ``a_outside_unchanged`` where packet
       ``S`` took the first sample after the load
   * - the trailer's slice handed over as a shift slice
     - node_stream (bw13)
     - ``a_slice_kind``
   * - first-load samples passed to the node as out bits (scan unit)
     - unload_basic and restart_same (small)
     - ``a_outside_unchanged``
   * - the hops' stage counts taken in reverse host order, so that
       ``NETWORK_LATENCY`` stays the same
     - unload_basic (SoC)
     - ``a_host_arrival`` (hosts 1 and 3), ``a_hop_data`` (every hop)
   * - every hop given one stage more than ``HOP_STAGES`` says
     - unload_basic (small)
     - ``a_network_latency``, ``a_host_arrival`` (host 1), ``a_hop_data``
       (both hops)

``a_hop_data`` fired without a fault at one hop of the SoC build while it
compared the hop's output with ``$past`` of its input, so the top checker
keeps its own delay line for every hop, as the repeater checker does.

``rlb_ssn_network_checker`` is bound to ``rlb_ssn_top`` and holds the twins
of ``ssn_network``. It counts the stream bits from word 0 with its own
counter, finds the stream bit that ends each active host's trailer slice from
the shadow configuration, and expects ``done`` ``D(h)`` + 5 cycles after the
word that holds it, for the last host to finish. Its last five rows above ran
in one copy of the RTL with the checkers of the current tree, with
``+verilator+error+limit+50``. The same copy without a plusarg passes
unload_basic, abort_phases and abort_sweep.

Mutation testing
~~~~~~~~~~~~~~~~

``dv/tests/cases/ssn_mutants.tsv`` holds the block's rows, drawn by
``scripts/draw_mutants.py --block ssn`` with the seeds in the table's header
and run by ``scripts/run_mutants.py`` with the block's table and unit folder.
The draw of seed ``rlb-ssn-mutants-1`` took 30 rows, half in control logic,
across the register file, the controller, the node, the scan unit and the
repeater stages, and the draw of seed ``rlb-ssn-mutants-2`` added s31 in place
of s04. Each row is applied to its own copy of ``rtl/`` under
``build/ssn_mutants/`` and never to the design. Node rows run against the node
testbench, the repeater row against the repeater testbench
(``dv/ssn/unit/tb_ssn_hop.sv``), and the others against top-level tests of the
small build. ``make ssn-mutants`` gives these results:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Rows
   * - killed by the test of its row
     - s01 to s03, s05 to s17 and s19 to s31 (29 rows)
   * - proved equivalent
     - s18, which changes a reset literal that packs to the same value.
       ``dv/mutants/s18.eqy`` proves the node unchanged
   * - removed
     - s04, whose line is gone, because the register file now merges the
       written bytes of every staged field through one function

s10 and s29 survived the earlier tests, because none had an unload host
overlapping a lower-numbered host and none combined mismatches with masks.
overlap_order and masked_mismatch were written for them and kill both. s31
makes every per-host result register read as ``HOST_STATUS``. It survives the
registers test, which runs no session and so reads every result register as
zero, and is killed by unload_basic, which reads the registers back after its
sessions.

Gate level
~~~~~~~~~~

The synthesis document (Gate-level checks) describes the gate-level checks of
this block and gives their results. The two builds are laid out outside CI
with ``make pnr-ssn_small`` and ``make pnr-ssn_soc``.
