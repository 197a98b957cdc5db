Fault coverage of the demonstration CUT
=======================================

The coverage targets are measured on a demonstration CUT of the team's own,
by kyupy fault simulation of its Yosys netlist. The CUT, the LBIST run and the
deterministic top-up are described below, each with the make target that
measured its figures.

Demonstration CUT and LBIST
---------------------------

The demonstration CUT is a pipelined complex multiply-accumulate with a control
state machine, written as a testbench model in ``dv/cut``. Operands are 12 bits
(real and imaginary), the four partial products 24 bits, and the two
accumulators 32 bits with optional saturation. A result is scaled by a
programmable right shift and saturated to 16 bits. The state machine counts the
operations of a frame, emits the result, holds the pipeline while the output is
not taken, and stops in an error state on an illegal opcode. The pipeline
stages sit in six clock domains, and the input and output wrapper cells in two
more, so the CUT uses all eight domains.

``make cut-netlist`` maps the core with Yosys to simple two-input gates (AND,
NAND, OR, NOR, XOR, 2:1 MUX, inverter) and plain D flops, and renames them to
the cell names of kyupy's built-in GSC180 library description (``AND2X1``,
``MX2X1``, ``DFFX1`` and so on), so that kyupy reads the netlist with that
library. No PDK cells are involved. The same target writes the chain map
``build/cut/chain_map.txt``, whose header gives its format.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Gates (two-input and inverters) and flops
     - 6,025 and 332
   * - Scan cells
     - 435: 324 core flops, 63 input and 48 output wrapper cells
   * - Chains
     - 64, of 2 to 13 cells; chain *i* is in domain *i* mod 8
   * - X source
     - the 8-bit non-scan trace register, never reset; its 8 output cells
       form chain 63, which mask entry 0 masks
   * - Testbench build
     - ``smallcut``: the small build with ``LONGEST_CHAIN`` = 13

Every core input is driven by a wrapper cell that keeps its value on a capture
pulse, and every core output is captured by a wrapper cell, so the core is
fully controllable and observable through the chains.

LBIST session
~~~~~~~~~~~~~

The session is the one a user would program for a stuck-at run. One capture
pulse with all eight domains simultaneous captures every cell from the loaded
state, which is what a single-frame stuck-at simulation needs. The domains are
gated branches of one functional clock, so no launch or capture crosses an
unrelated clock.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - PRPG
     - ``PRPG_POLY`` 0 (feedback mask 0xC5), seed entry 0 at its reset value,
       no reseeding
   * - Weights and low-toggle
     - weight code 0 (0.5) for every group, ``LOW_TOGGLE`` 0
   * - Shift and capture
     - ``SHIFT_DIV`` 0, ``SETTLE`` 4, ``PULSES`` 0, ``STAGGER`` 0,
       ``DOMAIN_EN`` 0xFF, ``L`` 13, ``P`` 8,192
   * - Masking
     - ``MASK_EN`` 1, ``MASK_INTERVAL`` 1, ``MASK_COUNT`` 1, entry 0 masks
       chain 63
   * - MISR
     - ``MISR_POLY`` 0

The per-pattern period is 22 cycles, and the session ends in cycle 180,334.

Results
~~~~~~~

The fault list holds both stuck-at faults of every line that kyupy simulates
(gate outputs, fanout branches, flop inputs and outputs, core ports), 39,102
faults. Equivalent faults through buffers, inverters, single-fanout nets and
the controlling values of AND, NAND, OR and NOR are collapsed to 24,864. Clock
nets, the scan path and the wrapper cells are not in the list. A fault counts
as detected when it changes a captured value in an unmasked chain in at least
one pattern. MISR aliasing is not modelled. The coverage is taken over all
collapsed faults, untestable ones included.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Measured by
   * - LBIST stuck-at coverage, 8,192 patterns, all 24,864 collapsed faults
     - 96.04% (23,879 detected)
     - at least 90%
     - ``make coverage-lbist`` (about 3 minutes)
   * - The same after 64, 256, 1,024 and 4,096 patterns
     - 92.41%, 94.80%, 95.19%, 95.63%
     -
     - ``make coverage-lbist``
   * - LBIST stuck-at coverage on a fixed sample of 2,000 faults (CI)
     - 96.35%
     - at least 90%
     - ``make coverage-lbist-sample`` (about 1 minute)
   * - Signature of the 8,192-pattern session in RTL, against the model fed
       the netlist's responses
     - 0xC262_981F in both, ``pass``, with two sets of X values
     - equal
     - ``make top-test``: ``smallcut cut_lbist`` seeds 1 and 2
   * - Stuck-at faults forced in the CUT model (an input, a flop's D, a
       flop's Q, an output)
     - 4 of 4 end with ``fail``, each with the signature that the netlist
       gives with the same fault
     - fail
     - ``make top-test``: ``smallcut cut_fault`` seeds 1 to 4

The expected signatures come from ``scripts/faultsim.py``. It takes the loads
of every shift pulse from the reference model, simulates the netlist with
kyupy, builds each pattern's unload from the captured cells and the next
load's pad bits, and feeds these unloads to the reference model's MISR. The RTL
is not involved, and the session's golden signature is this value.

With masking switched off, the RTL session gives a different signature for
each set of X values (0x96AB_D695 and 0x0850_74A3 for seeds 1 and 2), so the X
source is live and the mask is what keeps the signature stable.

Deterministic top-up
--------------------

The faults that the 8,192-pattern LBIST run leaves undetected are given to a
SAT-based stuck-at ATPG (``scripts/atpg.py``, python-sat with CaDiCaL). It
works on the same kyupy view of the Yosys netlist as the LBIST fault
simulation, with every chain cell (flop and input wrapper cell) free and every
flop and output wrapper cell of an unmasked chain observed, for one capture
pulse in all domains. For each fault it either returns a test cube on the scan
cells or proves that no load detects the fault. Each cube is reduced to the
care bits that imply the detection by a backward justification, and is then
mapped to chain and pulse through the chain map. Compatible cubes are merged
into one pattern while their care bits stay at most 90% of the
``NUM_CHANNELS·(W + L)`` channel bits and the reference model's encoder still
solves them. The encoded loads come from the model's decompressor map and are
fault-simulated in kyupy, and every fault they detect is dropped before the
next batch of cubes.

You run the whole flow with ``make coverage-topup``. It needs the full LBIST
run, which it starts through ``make coverage-lbist``. The small build is used
(4 channels, ``L`` = 13, ``W`` = 13 by the encoder's rule, 104 channel bits per
pattern, ``SETTLE`` = 12, chain 63 masked).

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
     - Make target
   * - Collapsed stuck-at faults
     - 24,864
     - ``make coverage-lbist``
   * - Detected by LBIST (8,192 patterns)
     - 23,879
     - ``make coverage-lbist``
   * - Detected by top-up
     - 811
     - ``make coverage-topup``
   * - Proved undetectable
     - 174 (140 reach no capture point of an unmasked chain, 34 proved by SAT)
     - ``make coverage-topup``
   * - Aborted (20,000 conflicts per fault)
     - 0
     - ``make coverage-topup``
   * - Coverage of detectable faults, LBIST and top-up
     - 100.00% (target 99%)
     - ``make coverage-topup``
   * - Top-up patterns
     - 171, with 37 care bits each on average
     - ``make coverage-topup``

Undetectable here means undetectable in this scan configuration. The 140
unobservable faults lie in logic whose only capture points are the output
wrapper cells of the masked chain or the non-scan trace flops, so they carry X
and are masked in every session.

The ``cut_topup`` test (``smallcut`` testbench build) loads the encoded
channel words of every top-up pattern through the tester of the deterministic
environment, after a sync event at a random delay. It checks every care bit on
``chain_si``, and it requires the signature read back, and the reference
model's signature fed with the CUT model's unloads, to equal the signature that
the model computes from the netlist's responses. CI runs the same flow on the
LBIST run's 2,000-fault sample (``make coverage-topup-sample``).
