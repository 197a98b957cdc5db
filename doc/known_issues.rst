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
   * - 533 MHz in ASAP7 after layout
     - ``make synth`` meets 533 MHz at both corners with an ideal clock and no
       wire delay (worst setup slack +611.8 ps). No layout has been run, and
       the hold margins before the clock tree are small (+13.7 ps at
       ``chain_so``). The start check in the session controller is the worst
       path between flops.
   * - Size of the large build
     - ``make synth`` maps the large build to 66,691 cells, above the plan's
       estimate of 30,000 to 40,000. The signature history and the chain
       interface flops account for most of the difference. A layout would run
       unit by unit or at reduced sizes.
   * - Formal proofs
     - Not run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Description
   * - X inside one capture window
     - Masking gates a chain at the compactor. With two or more capture pulses,
       or staggered domains, an X captured on a masked chain can reach an
       unmasked chain through the CUT's logic within the same window. No shift
       length prevents it. ``top`` mask_x uses one simultaneous pulse.
   * - Phase-shifter separation at small PRPG widths
     - The shipped builds have no two chains within MAX_CHAIN_LENGTH shifts of
       each other for any polynomial. At PRPG_WIDTH 32 with 2,048 chains some
       chains repeat each other one shift apart, and at PRPG_WIDTH 16 no table
       can keep 1,024 chains 256 shifts apart. Those corners are not checked.
   * - APB access across a reset
     - An access whose setup cycle falls in reset is never completed. The
       specification requires the APB master to be reset with ``rst_n``; no
       test covers a master that is not.
   * - Four-state masking check
     - Icarus Verilog cannot compile interface ports, so ``icarus-test`` runs on
       the design as Yosys elaborates it (proc and flatten only), not on the
       RTL source.
   * - Deterministic linear map check
     - ``galois`` takes the deterministic map from builds with LONGEST_CHAIN 12
       (small) and 8 (large), not from the full shift lengths.
   * - Reset during a deterministic session
     - Not tested.
   * - Mutants m05 and m06
     - Waived, not proved. The shadow configuration (m05) is an output of the
       register file, so a unit-level equivalence proof fails by construction,
       and a whole-block proof was undecided after 900 s. The unit-level proof
       of m06 passed before the signature history was added to the session
       controller and is undecided after 300 s since.
   * - APB protocol violations
     - A master that starts a new setup phase while a mask-table access is
       pending can read an out-of-range mask word, which is X in four-state
       simulation at builds with 32 or fewer chains. The APB protocol excludes
       this.
   * - Demonstration CUT and its fault model
     - The CUT maps to 6,025 gates, above the planned 5,000. The fault list
       leaves out clock nets, the scan path and the wrapper cells, and MISR
       aliasing is not modelled. kyupy 0.0.5 mis-schedules nets that nothing
       reads, so ``scripts/faultsim.py`` removes them before simulation.
   * - Zero-guard check in the pattern-generator testbench
     - It checks that the guard fires in a zero-seed session and never
       otherwise, but not the cycle of the pulse.
   * - History snapshot that meets an abort
     - The specification writes a snapshot due in cycle *Q* + 1 and drops one
       due in *Q* + 2. The testbench does not predict ``HIST_COUNT`` or
       ``HIST_FULL`` around an abort, and ``top`` hist_abort_edge accepts
       either count and checks only the written value.
   * - Reference model
     - One global instance, so a testbench cannot run two models at once. The
       model does not cover abort, APB or interrupt behaviour; the top-level
       testbench predicts those from the specification.
   * - ``top`` cover_start_after_abort (listed ``known``)
     - A start arbitrated in cycle *Q* + 2 of an abort in mid-shift. The
       specification has the outputs follow the aborted session through *Q* +
       2, and the RTL does so (small build, seed 1, cycle 1702: ``bist_active``
       1, ``scan_en`` and ``cut_clk_en`` 0xFF). The testbench opens the new
       session's record in that cycle and expects all three low, so the test
       fails. The testbench keeps one session record and one model, so it
       cannot predict the overlap. ``cover_start_at_abort_end`` reaches the
       same cover point with an abort in *E* - 1, where the expected outputs
       agree.
   * - Zero guard on a deterministic reload
     - The branch arm that loads the guard state when the pattern seed copy is
       zero (``rlb_pattern_gen``) is never run. The start check refuses a zero
       seed at the top level, and the pattern-generator testbench runs LBIST
       sessions only. It is the one unhit line or branch of ``make coverage``.
