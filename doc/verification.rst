Verification
============

The design is checked at the levels below, all but the gate-level checks run by
``make ci``. Expected values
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
   * - Gate-level checks
     - the small build's synthesized netlist with the platform's cell models
       passes the top-level test ``lbist_random`` in Verilator, and leaves
       reset from X with every control output known in Icarus Verilog
     - ``make gate-test`` (outside CI, after ``make synth-small``)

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
