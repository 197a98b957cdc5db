# Rancocas-LBIST

Rancocas-LBIST is a logic BIST and scan-compression controller for a
scan-inserted core. It loads every scan chain from a reseedable PRPG through a
phase shifter, or from tester channel data through the same ring used as a
decompressor, pulses the core's clock gates for shift and at-speed
launch-off-capture in up to eight clock domains, and compacts every unload
through an X-masking XOR compactor into a MISR whose final value is compared with
a golden signature. Software reaches it over APB4, and a safety manager can start
and abort in-field runs with two pins. The repository also holds two companion
blocks, each usable alone and using none of the LBIST block's units: the SRAM
BIST engine with repair and the streaming-scan network (see their sections
below).

```
          APB4                                    sm_start  sm_abort
            |                                          |        |
     +------v-------+  shadow config, seeds   +--------v--------v---+
     | rlb_regfile  |------------------------>|  rlb_session_ctrl   |--> done pass fail
     | status, irq  |<------------------------|  arbitration, check |--> bist_active
     +------^-------+   status, events        +---------+-----------+
            |  live signature                           | phases, seeds
            |                                           v
     +------+-------+   +----------------+   +---------------------+
     |   rlb_misr   |<--| rlb_compactor  |<--|    rlb_chain_if     |--> chain_si
     | golden match |   | XOR trees      |   | shift counter, 1/N |<-- chain_so
     +--------------+   +-------+--------+   +----------^----------+
                                |                       | ps_data, hold
                                v            +----------+----------+
                             chan_out        |   rlb_pattern_gen   |
                                             | PRPG, phase shifter |
     +-----------------+                     | weights, hold select|
     | rlb_capture_seq |--> scan_en          +---------------------+
     | settle, pulses  |--> cut_clk_en
     +-----------------+
```

## Features

- One parameterized design with two shipped builds, set by `rtl/rlb_small.f`
  (64 chains up to 512 long, 4 channels, 32-bit PRPG and MISR) and
  `rtl/rlb_large.f` (1,024 chains up to 256 long, 16 channels, 64-bit PRPG and
  MISR), both with 8 clock domains.
- PRPG from a table of four primitive polynomials for every degree from 16 to 64,
  seed table with reseeding per interval, and a zero guard.
- Phase shifter with 3, 5 or 7 taps per chain from constant functions, weighting
  of 0.25, 0.5 or 0.75 per chain group, and low-toggle fill that holds chain
  groups during shift.
- Shift at 1/1 to 1/8 of the clock, settle of 1 to 255 cycles, 1 to 4 capture
  pulses, simultaneous or staggered domains. The per-pattern period is exactly
  L·N + SETTLE + C + 4 cycles.
- Deterministic top-up: the 64-stage ring generator with channel injectors, a
  seed reload and W warm-up steps per pattern that overlap the capture window,
  and a sync event on `chan_in[0]` that fixes the tester's schedule. The
  reference model holds the GF(2) encoder.
- Per-chain X-masking from a 64-entry mask table, one mask per pattern or per
  interval. The large build maps the table to four ASAP7 `fakeram7_64x256`
  macros.
- XOR compactor with one pipeline stage per 64 inputs, MISR with folding and
  golden compare, coherent signature readout during a session.
- Start and abort from APB or the safety manager with one arbitration stage,
  configuration check at start, LOCK for in-field use, W1C interrupts.
- A 64-entry history of intermediate signatures, one snapshot per 2^K patterns,
  readable during and after a session for diagnosis.

`doc/known_issues.rst` lists every open item.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, session timeline and every rule you can see from outside |
| `doc/design.rst` | units, their interfaces and pipeline contracts |
| `doc/design_review.rst` | review findings with their fixes and covering tests |
| `doc/verification.rst` | test levels, the reference model and the mutants |
| `doc/synthesis.rst` | constraints and timing of the large and small builds, gate-level checks |
| `doc/coverage.rst` | the demonstration CUT, LBIST and top-up fault coverage |
| `doc/known_issues.rst` | features not built, targets not met, weaknesses |
| `sw/rlb_regs.h` | register offsets and fields for software |

## Running the checks

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with eqy,
Yices and Bitwuzla, Icarus Verilog, Verible, gcc and Python 3.
The test command is

```
make ci
```

It runs lint (Verilator `-Wall` and slang on the small, large and four corner
builds), the self-checking tests (reference-model self-test, unit testbenches of
the pattern generator and the capture sequencer, top-level tests, galois checks,
the four-state masking check in Icarus Verilog, the encoding rate), Yosys
elaboration of every build, line, branch and cover-point coverage of the test
runs, the SymbiYosys proofs and the mutants, and ends with a line
`N passed, N failed`. The same groups run the SRAM BIST block's and the
streaming-scan network's checks, which `make mbist-lint`, `make mbist-elab`,
`make mbist-test`, `make mbist-coverage`, `make mbist-mutants` and the
`ssn-` targets of the same names run alone, with the proofs `make
formal-mbist_*` and `make formal-ssn_*`. `make lint`, `make test`, `make elab`,
`make coverage`, `make formal` and `make mutants` run one group, side by side on
every core unless you give `-j`. `make coverage` runs no test. It reads the
coverage data that the test runs of the last `make test` left for each block.

In `make ci` every check is a make job of its own, and the jobs run side by
side on every core (`nproc`, or `CI_JOBS=N`). The longest builds start first,
each test starts as soon as its build is done, and `make coverage` follows the
tests. `make ci` deletes the precompiled headers of each finished Verilator
build, which would otherwise take about 8 GB of disk. `.ci/run` stops at once
when the disk holds less than 6 GB free (`CI_DISK_GB`), installs the Python
packages at fixed versions into a virtual environment under `build/` and calls
`make ci`. On a fresh clone with an empty `HOME`, `.ci/run` ran 900 checks in
1,212 s (20.2 minutes) on five jobs (`CI_JOBS=5`) beside two layouts, and its
build folder held 2.8 GB of disk at the end (an earlier run measured a peak of
3.7 GB). `make synth` and `make pnr` (outside CI) need the
OpenROAD flow scripts in `FLOW_HOME`, and `make gate-test` (outside CI) needs
Icarus Verilog and the netlists of the `make synth-<build>` target of each
build it checks.

## Measured results

All figures come from the make target named beside them, on the current tree.

| Result | Figure | Make target |
| --- | --- | --- |
| Top-level tests (small and large builds, variants with other LONGEST_CHAIN values, the demonstration CUT build and four corner builds) | 153 of 153 pass | `make top-test` |
| Unit tests (pattern generator in 4 builds, capture sequencer in 2) | 56 of 56 pass | `make unit-test` |
| Per-pattern period against L·N + SETTLE + C + 4, N = 1 to 8, simultaneous, staggered and deterministic, warm-up at its limits | equal in all 72 measurements | `make top-test` (tests `period`, `det_period`, `det_lead_limits`, `det_abort_switch`) |
| Random cubes at 90% care bits that encode, small build (L = 1, 2, 8, 16, 512) | 97.0% to 99.2% (target 95%) | `make encode-check` |
| Random cubes at 90% care bits that encode, large build (L = 1, 2, 8, 16, 256) | 98.2% to 100% (target 95%) | `make encode-check` |
| Masked chains carrying X in four-state simulation | no X on `chan_out` or the signature | `make icarus-test-small` |
| Polynomial table | 196 of 196 primitive | `make galois-check` |
| Phase-shifter rows | distinct in both builds and at PRPG_WIDTH 16 with 1,024 and 2,048 chains; no two chains within MAX_CHAIN_LENGTH shifts for any polynomial of either build | `make galois-check` |
| LBIST and deterministic linear maps from RTL impulse responses | equal the model's maps, superposition holds | `make galois-check` |
| Stuck-at coverage of the demonstration CUT, LBIST alone, 8,192 patterns | 96.04% of 24,864 collapsed faults (target 90%) | `make coverage-lbist` (outside CI; CI runs a 2,000-fault sample) |
| The same with deterministic top-up (171 patterns) | 100.00% of detectable faults (target 99%) | `make coverage-topup` (outside CI; CI runs the sample flow) |
| 8,192-pattern LBIST session in RTL against the CUT model | signature equal to the model's from netlist responses; 4 of 4 forced CUT faults fail | `make top-test` (tests `cut_lbist`, `cut_fault`) |
| Large build at 533 MHz in ASAP7 after synthesis (ideal clock, no wires), four mask-table macros | worst setup slack +287.3 ps (slow corner), worst hold slack between flops and macros +33.1 ps (fast corner), 66,287 standard cells, 10,915 flops | `make synth-large` (outside CI) |
| Small build at 533 MHz in ASAP7 after synthesis (ideal clock, no wires), mask table in flops | worst setup slack +287.3 ps (slow corner), worst hold slack between flops +45.2 ps (fast corner), 43,675 cells, 8,804 flops | `make synth-small` (outside CI) |
| Small-build netlist and large-build netlist at 256 chains, with the ASAP7 cell models (a plain flop model in Verilator) | `lbist_random` passes against the model's signature from random flop values on both; every control output known after reset from X on both | `make gate-test` (outside CI) |
| Line and branch coverage of `rtl/` over every unit and top-level test, with the listed exclusions | 863 of 863 lines (100%), 988 of 988 branch arms (100%) (target 90% each) | `make test`, then `make coverage` |
| Test-plan cover points | 72 of 72 hit | `make test`, then `make coverage` |
| Formal proofs at small sizes (ring never zero, masked chains isolated, single-bit error kept, scan_en and capture timing, abort to idle, start arbitration, mask-table port) | 7 of 7 proved unbounded | `make formal` |
| Mutants (deliberate one-line RTL faults) | of 30, 27 killed, 1 proved equivalent, 2 waived with reasons | `make mutants` |
| Small build laid out at 533 MHz in ASAP7, ports timed from the block's own clock tree | 42,100 cells, 13,440.7 um² die, 0 unrouted nets, 0 router DRC violations, 1,235 hold buffers; setup slack +98.8 ps (slow corner) and +255.9 ps (fast), hold slack +83.9 ps (slow) and +24.0 ps (fast); routed clock skew 26.7 ps (slow) and 19.2 ps (fast) | the flow calls of `make pnr-small`, run by stage (outside CI) |
| Large build at 256 chains laid out at 533 MHz in ASAP7, ports timed from the block's own clock tree | 46,041 cells, 20,125.1 um² die, 0 unrouted nets, 0 router DRC violations, 3,705 hold buffers; setup slack +91.7 ps (slow corner) and +252.7 ps (fast), hold slack +77.9 ps (slow) and +20.9 ps (fast); routed clock skew 43.4 ps (slow) and 35.5 ps (fast) | the flow calls of `make pnr-large_256`, run by stage (outside CI) |

The small build is laid out whole. The large build, at 66,287 cells, is past
the 40,000 cells at which a layout may run at reduced sizes, so `make pnr` takes
it at 256 chains with its 16 channels, 64-bit PRPG, ring and MISR, 32 groups,
history and one mask-table macro, and meets every check. The large build at
full size is synthesized and timed only. `doc/synthesis.rst` gives the constraints,
the worst paths and the layout, and `doc/coverage.rst` the demonstration CUT and
its fault simulation.

## SRAM BIST engine

`rlb_mbist_top` is a block of its own that tests up to eight single-port
synchronous SRAMs at speed through their test ports. It runs March algorithms
from a 16-entry table over solid, checkerboard, stripe and bit-index data
backgrounds, analyzes each memory's fails against its spare rows and spare IOs
while the test runs, applies the repair through the memories' repair inputs and
retests. Its APB, start, abort and result conventions are those of the LBIST
block, and it uses none of the LBIST block's units.

```
   APB4           sm_start sm_abort
     |                  |   |
+----v-------------+  +-v---v-------------+
| rlb_mbist_regfile|->| rlb_mbist_ctrl    |--> done pass fail bist_active
| repair registers |<-| passes, rounds    |
+----^--------+----+  +--+-------------+--+
     | log    | config   | pass         | clear, limits
+----+-------------+  +--v-----------+  +--v---------------+
| rlb_mbist_       |  | rlb_mbist_seq|  | rlb_mbist_bira[m]|
| fail_log         |  | March slots  |  | allocation-order |
+----^-------------+  +--+-----------+  | analyzers        |
     | fail events       | one slot      +--^---------------+
     |                   v per cycle        | fail events
     |            +--------------------+    |
     +------------| rlb_mbist_port[m]  |----+--> mem_test_en mem_ce mem_we
                  | counters, compare, |       mem_addr mem_wdata
                  | repair outputs     |<----- mem_rdata
                  +--------------------+-----> repair_row_* repair_io_*
```

### Features

- Up to eight single-port synchronous SRAMs of any geometry in range (2 to
  4,096 rows, 1 to 8 words per row, 4 to 64 bits, read latency 1 or 2, 0 to 2
  spare rows and spare IOs each), set per memory by 16-bit lanes of six
  parameters. `rtl/mbist/rlb_mbist_soc.f` is the SoC build (four memories) and
  `rtl/mbist/rlb_mbist_small.f` the small build (one memory).
- A 16-entry algorithm table that resets to March C-, with up and down order,
  1 to 8 operations per element and pause elements of up to 2^32 - 1 cycles.
- Solid, checkerboard, row stripe, column stripe and bit-index backgrounds, the
  last giving every pair of bits in a word both equal and opposite values.
- One operation per cycle with no idle cycle inside a pass. Each memory follows
  the shared slots in its own geometry and address order, and a pass takes its
  slots plus `MAX_RL` + 7 cycles.
- Per memory, one analyzer for each allocation order of its spares, taking a
  whole fail word every cycle. The solution uses the fewest spares, a retest
  marks faulty spares, and retry rounds use only the good ones.
- Parallel or serial sessions, go/no-go sessions with the repair registers
  applied, repair registers on their own reset with the commit at a normal end
  only, a 16-entry fail log with a drop counter, and the LBIST block's start,
  abort, LOCK and interrupt conventions. `sw/rlb_mbist_regs.h` is its register
  header.

### Documents

| Document | Contents |
| --- | --- |
| `doc/mbist_interface.rst` | ports, registers, pass and session timeline, repair analysis |
| `doc/mbist_design.rst` | units and their interface contracts |
| `doc/design_review.rst` | review findings of the plan and the specification (section SRAM BIST engine) |
| `doc/verification.rst` | test plan, cover points, coverage, proofs and gate-level checks (section SRAM BIST engine) |
| `doc/synthesis.rst` | synthesis and layout figures (sections SRAM BIST engine and Layout) |
| `doc/known_issues.rst` | open targets and weaknesses (section SRAM BIST engine) |

### Measured results

| Result | Figure | Make target |
| --- | --- | --- |
| Reference-model self-test (hand-worked cycle numbers, address orders, backgrounds, MB2 and MB4 cases, aborts with and without a claim of the safety manager, 4,500 random fail maps against the search) | 586 of 586 checks pass | `make mbist-model-test` |
| Top-level tests against the model, pin by pin every cycle (small, SoC and two multi-memory builds, random flop values at start, checkers and cover points bound) | 151 of 151 pass | `make mbist-top-test` |
| Pass length against slots + `MAX_RL` + 7, parallel and serial, go/no-go, analysis and retest passes | equal in all 926 passes (8 or 9 cycles beyond the slots; target at most 16) | `make mbist-top-test` (PASS_CYCLES lines) |
| Repair analysis, 10,000 random maps per spare configuration (0 to 2 rows by 0 to 2 IOs, 64-bit and 39-bit words), with all spares good and with faulty spares | 360,000 maps, 80,559 repairable: 0 misses, 0 false claims, 0 solutions above the minimum | `make mbist-unit-test` |
| Detection of stuck-at, transition, address-decoder, inversion, idempotent and state coupling faults, between words and within a word, March C- with the solid and bit-index backgrounds | each class detected in every run of `detect_classes` (small build, and two seeds on the multi3 build) | `make mbist-top-test` |
| Intra-word coupling at every bit distance of the 64-bit and 39-bit memories | state coupling missed with the solid background alone and detected with the bit-index backgrounds at every distance | `make mbist-top-test` (`intraword_coupling`) |
| Retention faults with a pause pair | detected | `make mbist-top-test` (`retention`) |
| SoC build at 533 MHz in ASAP7 after synthesis (ideal clock, no wires) | worst setup slack +548.5 ps (slow corner), +794.9 ps between flops; hold between flops +36.7 ps (fast corner); 31,917 cells, 4,572 flops | `make synth-mbist_soc` (outside CI) |
| Small build at 533 MHz in ASAP7 after synthesis | worst setup slack +578.2 ps (slow corner); hold between flops +36.7 ps; 13,197 cells, 2,199 flops | `make synth-mbist_small` (outside CI) |
| Line and branch coverage of `rtl/mbist` from the top-level tests of all four builds, with the listed exclusions | 1,015 of 1,015 lines, 785 of 785 branch arms (target 90% each) | `make test`, then `make coverage` (`mbist-coverage`) |
| Test-plan cover points | 87 of 87 hit | `make test`, then `make coverage` (`mbist-coverage`) |
| Formal proofs at small sizes (fail log order and counts, APB refusal rules, memory pins and repair outputs) | 3 of 3 proved unbounded, each at two sizes | `make formal` (`mbist_*`) |
| Mutants (deliberate one-line RTL faults of the block's own draw) | of 30, 27 killed, 1 proved equivalent, 2 waived with reasons; one more row left the table because its mutant does not build | `make mbist-mutants` |
| Small and SoC builds' netlists: `repair_parallel`, `gonogo_faults` and `reset_mid` against the model from random flop values, and reset from X | all pass on both; every control and repair output known after reset from X | `make gate-test-mbist_small`, `make gate-test-mbist_soc` (outside CI) |
| Small build's netlist in Icarus under the platform's flop model and the plain model of the Verilator runs | every output equal in all 11,304 cycles | `make gate-flop-compare` (outside CI) |
| SoC build laid out at 533 MHz in ASAP7, ports timed from the block's own clock tree | 33,069 cells, 8,892.1 um² die, 0 unrouted nets, 0 router DRC violations, 2,601 hold buffers; setup slack +66.9 ps (slow corner) and +554.5 ps (fast), hold slack +60.8 ps (slow) and +21.3 ps (fast); routed clock skew 26.2 ps (slow) and 19.3 ps (fast) | `make pnr-mbist_soc` (outside CI) |
| Small build laid out at 533 MHz in ASAP7 | 13,455 cells, 3,867.5 um² die, 0 unrouted nets, 0 router DRC violations, 841 hold buffers; setup slack +215.1 ps (slow corner) and +559.7 ps (fast), hold slack +68.6 ps (slow) and +26.9 ps (fast); routed clock skew 14.6 ps (slow) and 8.9 ps (fast) | `make pnr-mbist_small` (outside CI) |

Both builds are laid out whole.

## Streaming-scan network

`rlb_ssn_top` carries the scan channel data of several cores over one on-chip
bus of 8 to 64 bits. The data travels in packets of `PACKET_BITS` bits, one per
shift cycle, packed back to back across bus words. A host per core takes its
slice of every packet, shifts its core's channels, runs the core's capture, and
either returns the core's scan-out bits in its slice (unload mode) or compares
them on chip with expected and mask bits from the slice (compare mode), so
identical cores can share one slice. Its APB, start, abort and result
conventions are those of the LBIST block, and it uses no unit of the other
blocks.

```
  APB4
    |
+---v-------------+  shadow config   +-----------------+
| rlb_ssn_regfile |----------------->| rlb_ssn_ctrl    |--> ssn_active done
| results, irq    |<-----------------| check, marker,  |    pass fail
+-----------------+  status, results | abort drain     |
                                     +--+-----------+--+
                       clear, start, abort |        | marker
              +----------------------------+        v
              |               +-------------+  +-------------+
 ssn_in ----> | input stage --> rlb_ssn_host --> rlb_ssn_hop --> ... --> ssn_out
              |               | node: slice  |  0 to 2 stages
              +-------------->| runs, insert |
                              | scan: shift, |--> chan_in scan_en shift_en capture_en
                              | capture, cmp |<-- chan_out
                              +--------------+
```

### Features

- One to 16 hosts on a bus of any width from 8 to 64 bits, 1 to 32 channel
  lanes in and out per host, and 0 to 2 repeater stages after each host, set by
  8-bit lanes of three parameters. `rtl/ssn/rlb_ssn_soc.f` is the SoC build
  (32-bit bus, four hosts of 16, 16, 8 and 4 lanes, packets up to 1,024 bits)
  and `rtl/ssn/rlb_ssn_small.f` the small build (16-bit bus, two hosts of 4
  lanes, packets up to 256 bits).
- Packets of any length from the bus width up to `MAX_PACKET_BITS`, with no
  padding, and slices anywhere in the packet. Each host takes both runs of its
  slice in a word in one cycle and adds a fixed latency of 4 cycles in every
  mode and in idle, and each repeater stage 1.
- One bus word per cycle with no backpressure. Idle words pass uncounted, and
  a marker aligns every host to the same first word of a session.
- Per host: unload or compare mode, scan enable with a settle time of 1 to 255
  cycles, 1 to 4 capture pulses, a saturating 32-bit count of failing
  compares, and the pattern, shift and lanes of the first failing compare.
- A start check that refuses, with a cause bit each, overlapping unload slices
  and stream layouts that cannot cover the capture window, an abort with a
  drain of the network's latency, and W1C interrupts. `sw/rlb_ssn_regs.h` is
  its register header.

### Documents

| Document | Contents |
| --- | --- |
| `doc/ssn_interface.rst` | ports, registers, packet format, host timeline, session, abort and reset |
| `doc/ssn_design.rst` | units and their interface contracts |
| `doc/design_review.rst` | review findings of the plan and the specification (section Streaming-scan network) |
| `doc/verification.rst` | tests, the reference model, coverage and the proofs (section Streaming-scan network) |
| `doc/synthesis.rst` | synthesis, layout and gate-level figures (section Streaming-scan network) |
| `doc/known_issues.rst` | open targets and weaknesses (section Streaming-scan network) |

### Measured results

| Result | Figure | Make target |
| --- | --- | --- |
| Reference-model self-test (hand-worked sessions at bus width 8 with packets of 10, 9 and 8 bits, every start-check cause, SN1 to SN5 cases, abort, reset, 60 random sessions against a second derivation) | 21 of 21 pass | `make ssn-model-test` |
| Node against a bit-serial implementation of the stream (bus widths 8, 13, 32 and 64, random packets, slices, gaps, aborts, resets in and outside a stream, stray markers) | 48 of 48 runs pass, over 144,000 packets per bus width; the repeater stages alone at 0, 1 and 2 stages, 9 of 9 runs | `make ssn-unit-test` |
| Top-level tests against the model, every core-side pin and every out word compared in every cycle (small, SoC, a 13-bit bus with two repeater stages on every hop, a 64-bit bus, 16 hosts on a 64-bit bus; random flop values at start, checkers bound) | 180 of 180 pass | `make ssn-top-test` |
| Bus rate | one word per cycle with no stall; a session of *T* packets takes exactly ceil(*T* · `PACKET_BITS` / bus width) valid words on the small, SoC, 13-bit and 64-bit builds | `make ssn-top-test` (`targets`) |
| Latency | 9 cycles (small), 19 (SoC), 19 (13-bit bus), 6 (64-bit bus), each equal to `NETWORK_LATENCY`; each host 4 cycles and each repeater stage 1 | `make ssn-top-test` (`targets`) |
| Shift and capture | exactly (`PATTERNS` + 1) · `SHIFT_LENGTH` shifts per active host; `scan_en` low exactly `SETTLE` cycles before every first capture pulse; at the start check's equality every capture window is exactly `WINDOW` cycles over 40 patterns | `make ssn-top-test` (`targets`, `window_boundary`) |
| Line and branch coverage of `rtl/ssn` from the top-level tests of all five builds, with the listed exclusions | 653 of 653 lines, 754 of 755 branch arms (target 90% each) | `make test`, then `make coverage` (`ssn-coverage`) |
| Test-plan cover points | 85 of 85 hit | `make test`, then `make coverage` (`ssn-coverage`) |
| Formal proofs at small sizes (failing-compare count, repeater and node latency, slice hand-over and untouched bits by packet kind, shift and capture timeline, start check at full field widths and abort drain, session end, register file, and a network of one or two whole hosts: session end, no shift or capture outside a session, abort drain) | 8 of 8 proved unbounded | `make formal` (`ssn_*`) |
| SoC build at 533 MHz in ASAP7 after synthesis (ideal clock, no wires) | worst setup slack +246.8 ps (slow corner), +723.8 ps between flops; hold between flops +36.7 ps (fast corner); 32,559 cells, 4,961 flops | `make synth-ssn_soc` (outside CI) |
| Small build at 533 MHz in ASAP7 after synthesis | worst setup slack +259.2 ps (slow corner), +810.6 ps between flops; hold between flops +36.7 ps; 12,389 cells, 2,023 flops | `make synth-ssn_small` (outside CI) |
| Small and SoC builds' netlists: `compare_basic`, `mixed_modes`, `abort_phases` and `reset_mid` against the model from random flop values, and reset from X | all pass on both; every control output known after reset from X, and words pass unchanged at idle | `make gate-test-ssn_small`, `make gate-test-ssn_soc` (outside CI) |
| Small build laid out at 533 MHz in ASAP7, ports timed from the block's own clock tree | 12,615 cells, 3,773.3 um² die, 0 unrouted nets, 0 router DRC violations, 711 hold buffers; setup slack +122.7 ps (slow corner) and +264.2 ps (fast), hold slack +62.3 ps (slow) and +23.0 ps (fast); routed clock skew 23.8 ps (slow) and 16.3 ps (fast) | `make pnr-ssn_small` (outside CI) |
| SoC build laid out at 533 MHz in ASAP7, ports timed from the block's own clock tree | 32,351 cells, 9,317.5 um² die, 0 unrouted nets, 0 router DRC violations, 1,445 hold buffers; setup slack +98.7 ps (slow corner) and +253.3 ps (fast), hold slack +64.7 ps (slow) and +25.2 ps (fast); routed clock skew 25.8 ps (slow) and 20.6 ps (fast) | `make pnr-ssn_soc` (outside CI) |
| Mutants (deliberate one-line RTL faults of the block's own draw) | of 30, 29 killed, 1 proved equivalent by eqy; one more row left the table because its line is gone | `make ssn-mutants` |

Both builds are laid out whole. `doc/verification.rst` and `doc/synthesis.rst`
(sections Streaming-scan network) describe the checks, and `doc/known_issues.rst`
what they leave out.

## Release 1.1

Version 1.1 adds the SRAM BIST engine (`rlb_mbist_top`) with its SoC build
(`rtl/mbist/rlb_mbist_soc.f`) and small build (`rtl/mbist/rlb_mbist_small.f`)
to the LBIST builds of release 1.0. Every feature of its specification is
built, and each weakness in `doc/known_issues.rst` says why it is neither data
corruption nor a hang. In both the LBIST block and the SRAM BIST engine an
abort of a session that the safety manager started or missed ends it with
`done` and `fail`, so every `sm_start` is answered. On the RTL with that
change these were run and pass:

- `.ci/run` on a fresh clone with an empty `HOME` (lint, tests, elaboration,
  coverage, formal proofs and mutants of all three blocks): 900 passed, 0
  failed, in 20.2 minutes beside two layout runs on the same machine;
- `make synth-mbist_soc`, `make synth-mbist_small`, `make synth-small`, `make
  synth-large` and `make synth-large_256`;
- `make gate-test-mbist_soc`, `make gate-test-mbist_small`, `make
  gate-test-small`, `make gate-test-large_256` and `make gate-flop-compare`,
  each on a fresh netlist;
- `make pnr-mbist_soc` and `make pnr-mbist_small`, both SRAM BIST builds laid
  out whole, and the flow calls of `make pnr-small` and `make pnr-large_256`,
  the small LBIST build and the large one at 256 chains, run by stage, each
  with its own clock tree inside the 60 ps skew allowance of its port
  constraints.

The same `.ci/run` covers the streaming-scan network, whose `shift_en` and
`capture_en` are timed as clock-gate enables. `make synth-ssn_soc`, `make
synth-ssn_small`, `make gate-test-ssn_soc`, `make gate-test-ssn_small`, `make
pnr-ssn_soc` and `make pnr-ssn_small` were run with those constraints and pass.

The streaming-scan network (`rlb_ssn_top`) is in the repository with every
unit built and every check of a block run, coverage, proofs, gate level and
the layout of both builds included, but it is not part of release 1.1.

## Release 1.0

Version 1.0 ships the small build (`rtl/rlb_small.f`) and the large build
(`rtl/rlb_large.f`). Every feature of the specification is built, and each
weakness in `doc/known_issues.rst` says why it is neither data corruption nor a
hang. For this release `.ci/run` (lint, tests, elaboration, coverage, formal
proofs and mutants), `make synth`, `make gate-test` and `make pnr-small` were
run and pass. These were not met or not run:

- the layout of the large build at 256 chains, which stops in the clock-tree
  stage (known issues), and any layout of the large build at full size;
- gate-level simulation of the large build's netlist.

Since release 1.0 every port delay is taken from the clock arrival at one of
the block's own register clock pins, with a 60 ps skew allowance, and the
minimum output delays charge the far end's hold time instead of crediting it.
With those constraints `make synth` passes for both builds, and the small
build's layout (the flow calls of `make pnr-small`) routes every net with no
router violation and meets setup and hold at both corners. `make gate-test`
passes on the small build's netlist and on the large build's netlist at 256
chains. The large build at 256 chains has no finished layout with these
constraints: its first run, with a fixed-latency port clock, missed hold at the
fast corner by 23.7 ps, and its second run had not finished its detailed route
when this was written (known issues). The large build at full size is synthesized and timed only. The
SRAM BIST engine is not part of release 1.0.
