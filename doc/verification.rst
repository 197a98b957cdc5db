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
   * - Mutants
     - deliberate one-line RTL faults, each caught by a named test
     - ``make mutants``

The top-level test list is ``dv/tests/cases/top_tests.list``. A line marked
``known`` is a listed known issue whose failure does not fail CI; the list has
none at present.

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

Formal proofs
-------------

SymbiYosys proves these control properties at small sizes, and a proof passes
only when ``sby`` reports PASS. The times are from one ``make formal`` run with
two proofs at a time (``make formal-<name>`` runs one), and the bound checkers
carry the same properties as the concurrent assertions named in the table.
Every harness holds ``rst_n`` low in its first cycle only, so a reset during a
session is not covered.

.. list-table::
   :header-rows: 1
   :widths: 30 30 10 10 20

   * - Property
     - Unit and size
     - Engine
     - Depth
     - Result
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
       interfaces and every unit's session state are idle
       (``abort_idle``; ``a_abort_clear``, ``a_abort_idle``,
       ``a_clear_quiet_until_start``)
     - ``rlb_top``, 16 chains, ``MAX_CHAIN_LENGTH`` 4, 1 channel, widths 16,
       2 domains, 1 group, 1 seed and 1 mask entry, APB master bound to the
       protocol, safety-manager inputs free
     - ``abc pdr``
     - unbounded
     - pass in 5 s
   * - A start wins only on an idle block, ``sm_start`` takes a tie and the APB
       start is flagged ignored, ``ctl.start`` follows exactly one win, busy
       ends only with ``done`` or an abort, and a refused start shows ``done``
       and ``fail`` at *B* and holds them until the next win
       (``session_start``; ``a_win_on_idle_request``,
       ``a_start_once_per_win``, ``a_tie_to_sm``, ``a_tie_ignored``,
       ``a_busy_ends_with_result``, ``a_refuse_at_b``,
       ``a_refused_result_held``)
     - ``rlb_session_ctrl``, 2 domains, 1 seed entry, pattern count and the
       reseed and mask intervals up to 4 and every other field free, with
       ``sm_abort`` taken as a one-cycle pulse
     - ``abc pdr``
     - unbounded
     - pass in 2 s
   * - A mask-table access completes within 8 wait states (5 by the design),
       any other register within 1, an accepted write reaches the RAM exactly
       once and a read never writes, a read returns the written bits, and a
       session read always gets the RAM (``mask_port``; ``s_mask_wait_bound``,
       ``s_one_wait_state``, ``a_write_once``, ``a_session_owns_port``)
     - ``rlb_top`` at the size of ``abort_idle`` with 2 mask entries
     - ``abc pdr``
     - unbounded
     - pass in 24 s
