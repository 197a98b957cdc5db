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
       wire delay (worst setup slack +601.3 ps). No layout has been run, and
       the hold margins before the clock tree are small (+13.7 ps at
       ``chain_so``). The start check in the session controller is the worst
       path between flops.
   * - Size of the large build
     - ``make synth`` maps the large build to 66,395 cells, above the plan's
       estimate of 30,000 to 40,000. The signature history and the chain
       interface flops account for most of the difference. A layout would run
       unit by unit or at reduced sizes.
   * - Line, branch and cover-point coverage, formal proofs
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
     - No CI test drives a master that breaks the APB protocol, because the
       APB checker asserts the master's protocol in every simulation. The
       block ignores a setup cycle in the decision cycle of an access or in a
       wait state of a mask-table access (interface specification, APB port).
       A four-state probe at 32 and 64 chains checked this once: before the
       change such a setup phase made the pending mask-table access read an
       out-of-range word (X) or write another entry with the new transfer's
       data, and after it the open access completed as addressed.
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
