Verification
============

The design is checked at four levels, all run by ``make ci``. Expected values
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
       and tester models, in the small, large and corner builds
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

The top-level test list is ``dv/tests/cases/top_tests.list``. A line marked
``known`` is a listed known issue whose failure does not fail CI. The list has
one, ``cover_start_after_abort``, which is described in the known issues.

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
     - 163 of 163 (100.0%)
     - 201 of 202 (99.5%)
   * - ``rlb_regfile``
     - 224 of 224 (100.0%)
     - 242 of 242 (100.0%)
   * - ``rlb_session_ctrl``
     - 204 of 204 (100.0%)
     - 239 of 239 (100.0%)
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
     - 870 of 870 (100.0%)
     - 994 of 995 (99.9%)

The ``rlb_pkg`` and RAM wrapper rows are the package functions and RAM models
that run in simulation. Continuous assignments without a conditional operator
have no count, so the line figure covers procedural code and conditional
assignments only. Every one of the 70 cover points is hit. Twelve are hit once
each: six request collisions (``c_sm_start_beats_apb_start``,
``c_abort_beats_start_busy``, ``c_sm_start_lost_to_abort``,
``c_start_in_last_busy_cycle``, ``c_abort_meets_refusal`` and
``c_start_after_abort``), the two staging writes around a start,
``c_cfg_error_reseed``, ``c_cfg_error_weight``, ``c_det_warmup_zero`` and
``c_ctrl_start_and_lock``.
``build/coverage/report.txt`` gives every count. The one unhit branch arm is the
zero guard on a deterministic reload (``ring <= pattern_seed_zero ?
GUARD_STATE : pattern_seed``), which the known issues describe.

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
row, ``MUTANT_JOBS`` at a time (``nproc`` by default). A check copies ``rtl/``,
replaces the line, verilates the testbench into one compile unit, reuses the
Verilator runtime objects of the baseline build, and runs the test. The table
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

The table holds 33 rows: the 30 of the first draw, of which three left when
their lines were rewritten (m10, m11, m13), and three from a second draw (m31 to
m33). Of the 30 active rows, 27 are killed by their tests. m19 is proved
equivalent, and m05 and m06 are waived with the reasons in the table. All three
replace a reset value that is overwritten before it is first read.

The compactor's two-stage tree (m26) is elaborated only where more than 64
chains feed one channel, so the table runs that row on the ``top_tree2`` build
(the small build with 128 chains and one channel), which ``dv/mutants.mk``
defines.
