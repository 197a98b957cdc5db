Synthesis and timing
====================

``make synth`` synthesizes the large and the small build with the stock
OpenROAD flow on the ASAP7 PDK and times each netlist. ``make synth-large`` and
``make synth-small`` run one build. The flow reads the files of
``rtl/rlb_files.f`` (without the checkers and without the behavioural RAM
models of ``dv/models/``) with the parameters of ``rtl/rlb_large.f`` or
``rtl/rlb_small.f`` and the top ``rlb_top``. The flow's configuration is
``syn/config.mk``, which selects the build with ``RLB_BUILD``, the constraints
are in ``syn/constraint.sdc``, and the timing report is written by
``syn/timing.tcl``. Everything the flow writes goes to ``build/syn/``, and the
summary of a build is
``build/syn/reports/asap7/rlb_<build>/base/1_synth_timing.rpt``. The target
fails on any negative setup slack at the slow corner or hold slack at the fast
corner. It also fails when the netlist does not hold exactly the number of
mask-table macros that the build's parameters call for, or when one of the path
groups listed below finds no path.

You need the OpenROAD flow scripts in ``FLOW_HOME`` (``/opt/orfs/flow`` by
default). The flow reads the RTL with its slang frontend, flattens the design,
leaves ABC out of the generic pass (``SYNTH_ARGS = -noabc``) and maps to the
RVT cells of the slow corner. The adder map is left empty, so adders are built
from simple gates. Setup is timed at the slow corner (``WC``, 0.63 V, 100 C)
and hold at the fast corner (``BC``, 0.77 V, 25 C). Nothing is placed at this
stage, so the clock is ideal and wires add no delay.

Mask table
~~~~~~~~~~

In the large build the mask table (64 entries of 1,024 bits) is four
``fakeram7_64x256`` macros side by side behind ``rlb_ram_sp``. The flow reads
the platform's LEF and Liberty views of the macro (``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``) and keeps every cell of those libraries as a black box,
so the netlist contains exactly four macro instances and no model of their
contents. The Liberty view is added to the cell libraries of both corners. The
platform has one view of the macro (0.7 V, 25 C), so the same macro timing is
used at the slow and the fast corner: read data 218 ps after the clock, and
50 ps of setup and of hold on every input. For a layout run the macros get a
2 um halo, and the GDS check accepts their empty cells.

The small build's table (64 entries of 64 bits) is 4,096 bits, which is within
the limit that ``rlb_ram_sp`` keeps in flops, so its netlist has no macro and
the flow reads no macro views. Its mask-table path groups start at the table's
read flops and end at its words, and the address group ends at the read flops
through the word select.

Clock and ports
~~~~~~~~~~~~~~~

The block has one clock, ``clk``, with a period of 1,876 ps (533 MHz). Every
port of the block is at a flop, so the block itself needs little of the cycle
at a port, and the port delays give the rest to the route outside. Ports that
reach units placed beside the block get 40% of the cycle, and ports that can
cross the tile get 60%. No multicycle or false path is set.

.. list-table::
   :header-rows: 1
   :widths: 34 30 12 12

   * - Ports
     - Far end
     - Budget (ps)
     - Minimum delay (ps)
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot`` (in)
     - flops of the TAP bridge
     - 750.4
     - 20
   * - ``sm_start``, ``sm_abort``, ``rst_n`` (in)
     - safety manager, reset synchronizer
     - 750.4
     - 20
   * - ``chain_so`` (in)
     - last flop of each CUT chain
     - 1,125.6
     - 20
   * - ``chan_in`` (in)
     - pads
     - 1,125.6
     - 20
   * - ``prdata``, ``pready``, ``pslverr``, ``done``, ``pass``, ``fail``,
       ``irq`` (out)
     - TAP bridge, safety manager, interrupt controller
     - 750.4
     - -10
   * - ``chain_si``, ``scan_en``, ``bist_active`` (out)
     - first flop of each CUT chain, scan-enable trees, the chip's test muxes
     - 1,125.6
     - -30
   * - ``cut_clk_en`` (out)
     - the CUT's clock gates
     - 1,125.6
     - -30
   * - ``chan_out`` (out)
     - pads
     - 1,125.6
     - -30

The minimum input delay is the clock-to-output time of the driving flop at the
fast corner, with no credit taken for the wire. A minimum output delay is the
negative of what the far end must see held: the receiving flop's hold time
(10 ps), and for ports into the CUT also 20 ps of clock-gate insertion delay,
because the CUT's flops are clocked through the chip's clock gates and can see
the edge later than the block does. The channel ports assume that the chip
registers them at the pads in the same clock. ``scan_en`` is constrained as a
single-cycle path, which is stricter than the interface specification asks of
the integrator. Inputs are driven by a ``BUFx2`` cell, and every output carries
2 fF. The synchronous resets (``rst_n``, and ``repair_rst_n`` of the SRAM BIST
block) are timed as data, and no flop has an asynchronous reset, so there is no
recovery or removal check.

The chip's flops at the far end of each port sit on the same clock tree as the
block, so every delay is taken from the clock arrival at one of the block's own
register clock pins (``-reference_pin`` on the clock pin of the ``done`` flop),
which the propagated clock gives at each corner. A far-end flop can sit
anywhere in the tree, so a skew allowance of 60 ps is added on the side that
makes each check harder: to the budget of every maximum delay, and subtracted
from every minimum delay. Read with ``report_clock_latency`` from earlier runs
of ``make pnr-large_256`` and ``make pnr-small``, the routed large build at 256
chains has a skew of 51.6 ps at the slow corner and 36.6 ps at the fast corner,
and the small build 30.8 ps and 24.1 ps after global route. The layouts of
this tree have 43.4 ps and 35.5 ps in the large build at 256 chains, and
26.7 ps and 19.2 ps in the small build (``report_clock_skew`` on the routed
layout). A clock gate sits near the root of the
CUT's tree and can see the edge up to the whole insertion delay before the
leaves, so the setup of ``cut_clk_en`` takes 360 ps of insertion delay in
place of the skew (356.3 ps at the slow corner in the large build at 256
chains). The interface specification states this window for the integrator.

Before the clock tree is built every clock pin is ideal at zero, so the
synthesized netlist times the ports as if the chip's flops shared the block's
edge, and hold at a port then lacks the path delay that the skew allowance
asks for. ``make synth`` therefore judges hold only between the block's own
flops and macros, and reports hold at the ports without judging it. ``make
pnr`` judges every path at both corners with the propagated clock.

An earlier model timed the ports against a virtual clock whose source latency
of 200 ps to 370 ps was the slow corner's insertion delay. One SDC serves both
corners, so the fast corner's outputs had to hold until 370 ps while the
block's own clock arrived after about 180 ps, and the large build at 256 chains
missed hold there by 23.7 ps behind eight hold buffers on every output. That
model also gave the minimum output delays the wrong sign, which took 10 ps
(near) and 30 ps (far) off each output's hold requirement instead of adding it.

Results
~~~~~~~

The figures below come from ``make synth-large`` and ``make synth-small`` with
two cores each, on a machine shared with four layout runs and top-level tests.
Synthesis took 143 s and timing 38 s for the large build, and 193 s and 46 s
for the small build.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Large build
     - Small build
   * - Standard cells
     - 66,287
     - 43,675
   * - Flops
     - 10,915
     - 8,804
   * - Macros (``fakeram7_64x256``)
     - 4
     - 0
   * - Standard-cell area
     - 9,355.8 um\ :sup:`2`
     - 6,490.5 um\ :sup:`2`
   * - Macro area
     - 6,224.4 um\ :sup:`2`
     - 0
   * - Worst setup slack, slow corner
     - +287.3 ps
     - +287.3 ps
   * - Worst setup slack between flops, slow corner
     - +573.8 ps
     - +532.0 ps
   * - Failing setup endpoints, slow corner
     - 0
     - 0
   * - Worst hold slack between flops and macros, fast corner
     - +33.1 ps
     - +45.2 ps

.. list-table:: Flops per unit
   :header-rows: 1

   * - Unit
     - Large build
     - Small build
   * - ``rlb_chain_if``
     - 2,100
     - 157
   * - ``rlb_regfile``
     - 5,929
     - 3,673
   * - ``rlb_pattern_gen``
     - 1,374
     - 333
   * - ``rlb_compactor``
     - 1,140
     - 4,301
   * - ``rlb_capture_seq``
     - 128
     - 128
   * - ``rlb_session_ctrl``
     - 173
     - 173
   * - ``rlb_misr``
     - 65
     - 33
   * - ``rlb_top``
     - 6
     - 6

In both builds the worst setup path runs from the ``cut_clk_en`` flops to their
ports, because the clock gates' 360 ps of insertion delay comes on top of the
60% output budget. The paths between flops do not see the port constraints.

The macro area is the footprint of the four macros in their LEF view.

In the large build the worst setup path between flops runs from the shadowed
configuration in the register file through the start check into the session
controller. The table lists the worst paths between flops that
``make synth-large`` found at the slow corner, one for each pair of start and
end registers. Logic depth counts the cells between the two flops. The report
keeps apart the kinds of flop that a bus is mapped to, so the seed table can
take more than one row.

.. list-table::
   :header-rows: 1
   :widths: 10 8 30 30 22

   * - Slack (ps)
     - Depth
     - Start
     - End
     - Unit
   * - 573.8
     - 24
     - ``cfg.cfg[279]``
     - ``seed_load``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 579.5
     - 24
     - ``cfg.cfg[279]``
     - ``start``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 583.6
     - 24
     - ``cfg.cfg[279]``
     - ``causes_q[9]`` (``warmup``)
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 685.5
     - 22
     - ``cfg.cfg[279]``
     - ``gap_span_q[7]``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 878.6
     - 20
     - ``lead_count[1]``
     - ``shift_left[11]``
     - ``rlb_pattern_gen``
   * - 965.9
     - 19
     - ``sm_abort_prev_q``
     - ``phase_index_q[24]``
     - ``rlb_session_ctrl``
   * - 1,061.5
     - 15
     - ``lead_count[1]``
     - ``warm_left[2]``
     - ``rlb_pattern_gen``
   * - 1,065.0
     - 14
     - ``lead_count[1]``
     - ``train_on``
     - ``rlb_pattern_gen``
   * - 1,076.2
     - 17
     - ``hist_index_q[0]``
     - ``seed_table[0][414]``
     - ``rlb_regfile``
   * - 1,088.1
     - 16
     - ``addr_q[15]``
     - ``seed_table[0][79]``
     - ``rlb_regfile``

The start check is the longest logic in the block. In the check cycle the
shadowed domain enables are counted, the count is multiplied by the pulses per
domain and the gaps by the stagger gap, the settle time and shift divider are
added, and the sum is compared with the warm-up span (itself a product of the
warm-up and the shift divider). The result sets ``causes_q``, ``start`` and the
first seed load. In the large build it leaves about 30% of the cycle. The lead
to the first warm-up step registers the check's two sums in ``gap_span_q`` and
``warmup_span_q`` and subtracts them one cycle later, so the subtraction is not
on the check's path. The worst path into ``gap_span_q``
(+685.5 ps) shares its first 8 cells with the check's worst path. The
pattern generator has no copy of this arithmetic.

The paths through the mask table, the ring and the compactor are given below,
each as the worst path of its group in ``make synth-large``. A path from a
macro starts at the macro's clock pin and includes its 218 ps read.

.. list-table::
   :header-rows: 1
   :widths: 34 10 8 48

   * - Path group
     - Slack (ps)
     - Depth
     - Worst path
   * - Mask read into the active mask register
     - 1,561.9
     - 3
     - macro 3 ``rd_out`` to ``active_mask_q[895]``
   * - Mask read-modify-write (read data merged into write data)
     - 1,547.2
     - 2
     - macro 3 ``rd_out`` to macro 3 ``wd_in[103]``
   * - Mask read into the register read data
     - 1,413.2
     - 7
     - macro 0 ``rd_out`` to ``mask.rdata[0]``
   * - Macro address and enables
     - 1,407.7
     - 4
     - ``pattern_step`` (``rlb_session_ctrl``) to macro 0 ``addr_in[0]``
   * - Ring step, between flops
     - 1,295.1
     - 12
     - ``prpg_state[12]`` to ``prpg_state[0]``
   * - Injectors into the ring
     - 1,370.3
     - 10
     - ``chan_q[0]`` to ``prpg_state[60]``
   * - Ring into the phase shifter
     - 1,263.1
     - 10
     - ``prpg_state[63]`` to ``ps_data[459]``
   * - Active mask into the compactor trees
     - 1,431.8
     - 8
     - ``active_mask_q[992]`` to ``comp.data[0]``
   * - Unload flops into the compactor trees
     - 1,439.5
     - 7
     - ``so_data[128]`` (``rlb_chain_if``) to ``comp.data[0]``
   * - Hold at the macro inputs, fast corner
     - +33.1
     - 1
     - ``access_state_q[1]`` to macro 0 ``we_in``
   * - Hold from the macro outputs, fast corner
     - +185.8
     - 2
     - macro 0 ``rd_out`` to macro 0 ``wd_in[199]``

In the small build the worst path between flops is the same start check, at
+532.0 ps with 26 cells, which leaves a little over a quarter of the cycle. The
worst path into ``gap_span_q`` shares its first 17 cells with the check's worst
path. The table lists the worst paths between flops that ``make synth-small``
found at the slow corner, chosen in the same way as for the large build.

.. list-table::
   :header-rows: 1
   :widths: 10 8 30 30 22

   * - Slack (ps)
     - Depth
     - Start
     - End
     - Unit
   * - 532.0
     - 26
     - ``cfg.cfg[278]``
     - ``seed_load``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 550.8
     - 26
     - ``cfg.cfg[278]``
     - ``causes_q[9]`` (``warmup``)
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 573.2
     - 25
     - ``cfg.cfg[278]``
     - ``start``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 652.3
     - 22
     - ``cfg.cfg[278]``
     - ``gap_span_q[8]``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 841.2
     - 21
     - ``lead_count[4]``
     - ``shift_left[8]``
     - ``rlb_pattern_gen``
   * - 961.3
     - 19
     - ``sm_abort_prev_q``
     - ``phase_index_q[24]``
     - ``rlb_session_ctrl``
   * - 979.2
     - 19
     - ``addr_q[9]``
     - ``seed_table[1][207]``
     - ``rlb_regfile``
   * - 982.3
     - 17
     - ``addr_q[9]``
     - ``seed_table[1][448]``
     - ``rlb_regfile``
   * - 1,031.0
     - 16
     - ``addr_q[9]``
     - ``seed_table[0][486]``
     - ``rlb_regfile``
   * - 1,050.8
     - 16
     - ``addr_q[9]``
     - ``lock``
     - ``rlb_regfile``

The small build's compactor holds 4,301 flops, of which 4,096 are the mask
table. The worst path of each of its path groups is given below.

.. list-table::
   :header-rows: 1
   :widths: 34 10 8 48

   * - Path group, small build
     - Slack (ps)
     - Depth
     - Worst path
   * - Table read flops into the active mask register
     - 1,674.8
     - 3
     - ``read_data[32]`` to ``active_mask_q[32]``
   * - Table read-modify-write
     - 1,578.7
     - 5
     - ``read_data[63]`` to ``memory[10][63]``
   * - Table read flops into the register read data
     - 1,638.5
     - 4
     - ``read_data[42]`` to ``mask.rdata[10]``
   * - Address and enables through the word select into the read flops
     - 1,122.6
     - 13
     - ``pattern_step`` (``rlb_session_ctrl``) to ``read_data[36]``
   * - Ring step, between flops
     - 1,221.4
     - 11
     - ``ring[19]`` to ``ring[0]``
   * - Injectors into the ring
     - 1,339.0
     - 11
     - ``chan_q[0]`` to ``ring[23]``
   * - Ring into the phase shifter
     - 1,330.0
     - 9
     - ``ring[0]`` to ``ps_data[14]``
   * - Active mask into the compactor trees
     - 1,528.7
     - 6
     - ``active_mask_q[0]`` to ``comp.data[0]``
   * - Unload flops into the compactor trees
     - 1,536.5
     - 5
     - ``so_data[16]`` (``rlb_chain_if``) to ``comp.data[0]``
   * - Hold at the read flops and table words, fast corner
     - +50.8
     - 1
     - ``memory[10][10]`` to itself
   * - Hold from the table read flops, fast corner
     - +53.6
     - 1
     - ``read_data[0]`` to itself

Limits of these figures
~~~~~~~~~~~~~~~~~~~~~~~

The 64-entry signature history is 4,096 of the large build's register-file
flops and 2,048 of the small build's. Both builds have more than 40,000
cells, and the layout below takes the small build whole and the large build at
256 chains. The clock is
ideal and wires are not estimated, so the slacks show the logic only. In a
layout the mask-table macros can sit far from many of the 1,024 active-mask
flops and compactor inputs, so their wires matter more than at any other path
here, and a layout must time them again. The macro timing comes from one
typical view and is not scaled to either corner. The hold margin at the macro
inputs (+33.1 ps against a 50 ps hold requirement) is small before the clock
tree is built. OpenSTA warns (STA-1111) that the XOR, XNOR and
half-adder arcs of the fast-corner library, which is a later release than the
slow-corner one, do not match the slow corner's arcs, and (STA-1140) that the
macro library is read a second time for the fast corner. Hold through those
cells was not checked separately.

SRAM BIST engine
~~~~~~~~~~~~~~~~

``make synth-mbist_soc`` and ``make synth-mbist_small`` take the SRAM BIST
builds through the same flow configuration, with ``syn/mbist_constraint.sdc``.
Its port model is the LBIST block's, with the ``done`` flop of the controller
as the reference pin: 40% of the cycle for the APB, safety-manager and reset
ports and ``bist_active`` and the result outputs, and 60% for the memory test
ports, the read data and the repair outputs, whose memories can sit across the
die. The block has no RAM. The figures come from runs with two cores on a
machine shared with four layout runs and top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - SoC build
     - Small build
   * - Standard cells
     - 31,917
     - 13,197
   * - Flops
     - 4,572
     - 2,199
   * - Worst setup slack, slow corner
     - +548.5 ps
     - +578.2 ps
   * - Worst setup slack between flops, slow corner
     - +794.9 ps
     - +1,216.3 ps
   * - Worst hold slack between flops, fast corner
     - +36.7 ps
     - +36.7 ps

The worst setup paths of both builds end at the repair outputs. Their flops
also feed the port's compare, which finds the spares that serve a failing bit
or row, and that load slows them. The worst is ``repair_io_en`` of memory 1,
behind one buffer, in the SoC build and ``repair_io_index`` in the small build.
The worst paths from an input port follow at +550.3 ps in the SoC build and
+594.3 ps in the small build. They start at ``rst_n``, which decides with
``repair_rst_n`` in the decision cycle whether an APB access acts, and that
decision reaches the write enables of the register file and, through the pop,
the fail log's head (depth 11 in both builds). Between flops the worst path of
the SoC build is an analyzer's step, from its count of used spares (``used``)
into the flag that clears when its spares run out (``live``, depth 18). The
paths from that count into the spares an analyzer allocates follow at +838.2 ps
(depth 17). In the small build the worst path between flops runs from the
registered APB address through the decode and the pop into the fail log's head
(depth 11), 2.4 ps ahead of an analyzer's allocation (depth 12). Per unit, the
SoC build's flops are 1,609 in the fail log, 772 in the register file, 1,103 in
the four ports, 630 in the four analyzers, 225 in the sequencer and 166 in the
controller. Synthesis took 116 s and timing 29 s for the SoC build, and 111 s
and 19 s for the small build.

Streaming-scan network
~~~~~~~~~~~~~~~~~~~~~~

``make synth-ssn_soc`` and ``make synth-ssn_small`` take the streaming-scan
builds through the same flow configuration, with ``syn/ssn_constraint.sdc``.
Its port model is that of the other blocks, with the controller's ``done`` flop
as the reference pin: 40% of the cycle for the APB and reset ports and the
result outputs, and 60% for the bus and the core-side ports. ``shift_en`` and
``capture_en`` drive the cores' clock gates, so their setup takes the 360 ps of
insertion delay in place of the skew, as ``cut_clk_en`` does. The block has no
RAM. The figures come from runs on a machine shared with two layout runs.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - SoC build
     - Small build
   * - Standard cells
     - 32,559
     - 12,389
   * - Flops
     - 4,961
     - 2,023
   * - Worst setup slack, slow corner
     - +246.8 ps
     - +259.2 ps
   * - Worst setup slack between flops, slow corner
     - +723.8 ps
     - +810.6 ps
   * - Worst hold slack between flops, fast corner
     - +36.7 ps
     - +36.7 ps

The worst path of both builds runs from a host's ``shift_en`` flop to its
port, whose setup takes the clock gate's insertion delay. Between
flops, the worst path of both builds ends in the position registers of host 1's
node, which preset position 0 when a session is armed. It starts at the
controller's busy flag in the SoC build (depth 21) and at its check step in the
small build (depth 23). The other paths among the ten worst of both builds
start in the controller or the register file and end in the hosts' registers
that a session start presets or in the start check. Two of the small build's
run instead from a node's session register or a scan unit's shift count into
the scan unit's record of the first failing pattern (depth 19). None starts in a node's word or position registers, so the funnel, the out-bit
insertion and the position wrap are not the limit. Per unit, the SoC
build's flops are 876, 812, 692 and 630 in the four nodes, 316, 316, 255 and
208 in the scan units, 446 in the register file, 308 in the controller and 34
in the input stage and in each repeater stage. Synthesis took 97 s and timing
16 s for the SoC build, and 46 s and 13 s for the small build. Both builds
are laid out whole (Layout).

Layout
~~~~~~

``make pnr`` takes six builds through the stock flow to a routed and
extracted layout, from the same ``syn/config.mk``, with each block's own
constraints:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Target
     - Build
     - Why
   * - ``make pnr-small``
     - the small build, whole
     - the shipped build of the automotive team
   * - ``make pnr-large_256``
     - the large build at 256 chains
     - keeps the 16 channels, the 64-stage ring and PRPG, the 64-bit MISR,
       the 32 groups, the history and one ``fakeram7_64x256`` mask-table
       macro, at about 46,000 cells instead of 66,287
   * - ``make pnr-mbist_soc``, ``make pnr-mbist_small``
     - both SRAM BIST builds, whole
     - the shipped builds of the SRAM BIST engine
   * - ``make pnr-ssn_soc``, ``make pnr-ssn_small``
     - both streaming-scan builds, whole
     - the shipped builds of the streaming-scan network

The core is placed at 50% utilization (40% for the large build at 256 chains)
with a placement density of 0.60, and the flow repairs hold with a 30 ps
margin after the clock tree and again after global route. The target stops the
flow after six hours (``PNR_TIMEOUT``). ``syn/pnr_report.tcl`` then loads the
final layout with its extracted parasitics and the propagated clock. It counts
the signal nets without a route, takes the router's violation count from the
detailed-route metrics, times setup and hold at both corners, and measures the
clock tree's skew at both corners with ``report_clock_skew``. It fails on a
missing report or metric, an unrouted net, a router violation, a negative
slack, or a skew above the ``tree_skew`` allowance of the build's constraint
file, which every port delay assumes. It writes ``6_rlb_layout.rpt`` beside
the flow's reports in ``build/pnr/``.

.. list-table::
   :header-rows: 1
   :widths: 16 9 10 15 12 12 13 13

   * - Build
     - Cells
     - Die (um\ :sup:`2`)
     - Hold buffers (clock tree + global route)
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Clock skew WC / BC (ps)
     - Make target
   * - small
     - 42,100
     - 13,440.7
     - 1,235 + 0
     - +98.8 / +255.9
     - +83.9 / +24.0
     - 26.7 / 19.2
     - ``make pnr-small``
   * - large at 256 chains
     - 46,041
     - 20,125.1
     - 3,559 + 146
     - +91.7 / +252.7
     - +77.9 / +20.9
     - 43.4 / 35.5
     - ``make pnr-large_256``
   * - SRAM BIST SoC
     - 33,069
     - 8,892.1
     - 2,552 + 49
     - +66.9 / +554.5
     - +60.8 / +21.3
     - 26.2 / 19.3
     - ``make pnr-mbist_soc``
   * - SRAM BIST small
     - 13,455
     - 3,867.5
     - 829 + 12
     - +215.1 / +559.7
     - +68.6 / +26.9
     - 14.6 / 8.9
     - ``make pnr-mbist_small``
   * - streaming-scan small
     - 12,615
     - 3,773.3
     - 709 + 2
     - +122.7 / +264.2
     - +62.3 / +23.0
     - 23.8 / 16.3
     - ``make pnr-ssn_small``
   * - streaming-scan SoC
     - 32,351
     - 9,317.5
     - 1,445 + 0
     - +98.7 / +253.3
     - +64.7 / +25.2
     - 25.8 / 20.6
     - ``make pnr-ssn_soc``

Cells are standard cells without fill and tap cells. Every layout has no
unrouted net and no router DRC violation.

Every build was laid out with the constraints of this tree, and every figure
is met with no timing exception.
The small build's worst setup path is ``cut_clk_en`` into the CUT's clock
gates, whose setup takes the tree's insertion delay, and its worst hold path at
``BC`` runs from ``pwdata`` into the mask table's write data register. Its own
clock tree has a skew of 26.7 ps at ``WC`` and 19.2 ps at ``BC``. Both SRAM BIST builds' worst setup paths start at
``rst_n``, which is timed as data (design review, PT7): in the SoC build
through its buffer tree and four gates into a port's repair register, and in
the small build into the fail log's head. Their worst hold paths are outputs (``fail`` in the
small build, ``mem_wdata`` in the SoC build). The SoC SRAM BIST build's own
clock tree has a skew of 26.2 ps at ``WC`` and 19.3 ps at ``BC``, and the
small build's 14.6 ps and 8.9 ps, well inside the 60 ps allowance, which
therefore stays. The SoC SRAM BIST figures come from ``make pnr-mbist_soc`` on
three cores of a machine that also ran other layouts and the CI checks
(4,062 s, of which the detailed route took 2,824 s with a peak of 9.9 GB),
and the small build's from ``make pnr-mbist_small`` on two cores (2,807 s). The
worst setup paths of both streaming-scan builds are ``capture_en`` and
``shift_en`` outputs, whose setup takes the clock gates' 360 ps of insertion
delay. Their worst hold paths are a ``chan_in`` output in the SoC build and a
``shift_en`` output in the small build. Their own clock trees have a skew of
at most 25.8 ps, so their 60 ps allowance stays as well. ``make pnr-ssn_soc``
ran on four cores (3,980 s, of which the detailed route took 2,962 s with a
peak of 10.3 GB) and ``make pnr-ssn_small`` on three (1,958 s), beside each
other, the SRAM BIST layouts and the top-level tests. The small LBIST
build's come from the flow calls of ``make pnr-small`` and
``syn/pnr_report.tcl``, run by stage so that its detailed route did not
overlap another build's: to global route on two cores (1,901 s), then the
rest on six (2,419 s, of which the detailed route took 2,260 s for four
iterations, 13,821 violations after the first, with a peak of 14.9 GB).

The large build's row comes from the flow calls of ``make pnr-large_256`` and
``syn/pnr_report.tcl``, run by stage like the small build's: to global route
on two cores (1,451 s), then the rest on seven (2,166 s, of which the detailed
route took 2,019 s for four iterations, 15,392 violations after the first,
with a peak of 16.9 GB). Every net is routed with no router violation, and
setup and hold are met at both corners with no timing exception. Its worst
setup path is ``cut_clk_en`` and its worst hold path at ``BC`` a ``chain_si``
output. Its routed clock tree, timed with ``report_clock_skew`` on the final
layout and its parasitics, has a skew of 43.4 ps at ``WC`` and 35.5 ps at
``BC``, inside the 60 ps allowance.
Its first run, with the earlier port model (a virtual clock at a fixed latency
of 200 ps to 370 ps) and a 20 ps hold margin, missed hold at ``BC`` by 23.7 ps
on output ports, and before the port constraints changed, two runs of this
build stopped in the clock-tree stage behind 6,872 hold buffers.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gate-test`` runs two checks on each of six netlists: the small build's
from ``make synth-small``, the large build's at 256 chains from ``make
synth-large_256``, the SRAM BIST small and SoC builds' from ``make
synth-mbist_small`` and ``make synth-mbist_soc``, and the streaming-scan
network's small and SoC builds' from ``make synth-ssn_small`` and ``make
synth-ssn_soc``. ``make gate-test-<build>`` runs the two checks of one netlist.
The netlists are read from ``build/syn/results/asap7/`` with the platform's
Verilog models of the RVT cells and, for the large build, the behavioural model
of its mask-table macro. The target is not part of ``make ci``, and it stops
with a message when a netlist is missing or when the RTL or the flow
configuration changed after the netlist's synthesis started. The flow writes
``clock_period.txt`` into the results folder before it reads the RTL, and the
check dates the netlist by that file, because an RTL file saved while
synthesis runs is older than the netlist but is not in it. The netlist's top
is renamed, and ``dv/gate/rlb_top_gate.sv``, ``dv/gate/rlb_mbist_top_gate.sv``
or ``dv/gate/rlb_ssn_top_gate.sv`` takes the RTL top's name with the build's
parameters, so the block's own top-level testbench runs on the netlist as it
is. The bound checkers are left out, because the units they bind to are
flattened away, and every check of a test is made at the ports. The cell
models have zero delay.

Every flop of the six netlists is a ``DFFHQx4`` cell, which the platform
models with a sequential UDP. Verilator 5.052 evaluates that UDP out of order,
and in the small SRAM BIST netlist a three-flop pipeline lost a stage. Every
Verilator run therefore replaces the platform's sequential cells with the flop
model of ``dv/gate/rlb_gate_dff.sv``, which has the cell's ports and its
function for 0 and 1, and a netlist that uses any other sequential cell fails
to build. The runs from X in Icarus Verilog keep the platform's own model,
because they check how X leaves the flops at reset. The plain model is also
faster. ``lbist_random`` runs in 3 s on the small build's netlist, where an
earlier run of ``make gate-test-small`` with the platform's model took 133 s.

``make gate-flop-compare`` shows that the two flop models give the same run. It
simulates the small SRAM BIST netlist in Icarus Verilog once with each model,
under the stimulus of ``dv/gate/tb_mbist_gate_trace.sv``, writes every output
in every cycle, X and Z included, and requires the two traces to be equal. The
stimulus is a repair session on a memory model with one bit stuck at 1 and
another stuck at 0 in a different row, a go/no-go session with the repair
applied and started by ``sm_start``, an abort and a reset in mid-session, and
register reads after each.

The streaming-scan builds run the top-level testbench of ``dv/ssn/tb`` with
the reference model library of ``dv/ssn/model``. ``make gate-sim-ssn_small``
and ``make gate-sim-ssn_soc`` run each test of ``GATE_SSN_TESTS`` with seed
``GATE_SEED``. ``compare_basic`` and ``mixed_modes`` run whole sessions in
compare mode and with unload and compare hosts side by side. ``abort_phases``
aborts a session in its first load, in a capture window, in the final unload
and in the trailer, and runs each next session to its end. ``reset_mid`` pulls
``rst_n`` low in mid-stream, reads ``ID`` in the first cycle after the reset and
runs a new session. ``make gate-reset-x-ssn_small`` and ``make
gate-reset-x-ssn_soc`` run ``dv/gate/tb_ssn_gate_reset.sv`` in Icarus Verilog.
It holds ``rst_n`` low for four cycles with ``ssn_in_valid`` high and with
``ssn_in_data``, ``chan_out`` and the idle APB fields at X, and checks from the
first cycle after the reset takes effect that every control output is 0 or 1
and at its reset value. It then reads ``STATUS`` in the first cycle after the
reset, checks 64 idle cycles, reads every register of the build, expects a
read of the first host register beyond the build to be refused, writes
``IRQ_ENABLE``, and sends 4 · ``NETWORK_LATENCY`` cycles of random words with
gaps, each of which must leave ``ssn_out`` unchanged ``NETWORK_LATENCY``
cycles later.

The reset testbenches of the three blocks and ``tb_mbist_gate_trace.sv`` take
their APB setup, idle and cycle tasks from ``dv/gate/rlb_gate_apb_tasks.svh``.
The SRAM BIST and streaming-scan reset testbenches also take their output
checks from ``dv/gate/rlb_gate_check_tasks.svh``.

The table gives the last run of each target on the netlists whose synthesis
figures are given above. The times are wall-clock times on a machine shared
with a layout run and other builds.

.. list-table::
   :header-rows: 1
   :widths: 32 12 38 18

   * - Check
     - Flop model
     - Result
     - Make target, time
   * - Top-level test ``lbist_random``, seed 1, in Verilator, every flop
       starting from a random value (``+verilator+rand+reset+2``): seven
       sessions, the last with the model's signature as the golden value
     - plain
     - passes on both netlists. ``scan_en``, ``cut_clk_en``,
       ``bist_active``, ``chan_out``, the result ports and ``irq`` equal the
       model's in every cycle, ``chain_si`` at every shift pulse, and every
       register read its expected value. The last session passes with
       signature ``0x205e95ab`` on the small build and ``0x30d85a582f60dcc2``
       on the large build at 256 chains.
     - ``make gate-test-small``, 888 s to build and 3 s to run; ``make
       gate-test-large_256``, 320 s and 1 s
   * - Reset from X in Icarus Verilog: ``rst_n`` low for one cycle, ``psel``
       and ``penable`` low, the other APB inputs, ``chan_in`` and ``chain_so``
       left at X
     - platform UDP
     - ``scan_en``, ``cut_clk_en``, ``bist_active``, ``done``, ``pass``,
       ``fail``, ``irq``, ``pready``, ``pslverr`` and ``chan_out`` are 0 or 1
       in each of the 64 cycles after reset. All 27 bits are X before the
       first clock edge. Reads of ``ID`` and ``STATUS`` that follow return
       their reset values. The same holds for the large build at 256 chains,
       with its 16 ``chan_out`` bits (39 bits X before the first edge).
     - ``make gate-test-small``, 25 s; ``make gate-test-large_256``, 20 s
   * - SRAM BIST top-level tests ``repair_parallel``, ``gonogo_faults`` and
       ``reset_mid`` (``GATE_MBIST_TESTS``), seed 1, in Verilator, every flop
       starting from a random value, pins and results against the reference
       model in every cycle
     - plain
     - all three pass on both netlists. They run 3, 2 and 2 sessions, of
       25,981, 36,601 and 19,223 cycles on the small netlist and of 226,324,
       472,595 and 148,091 cycles on the SoC netlist.
     - ``make gate-test-mbist_small``, 308 s to build and 1 s per test;
       ``make gate-test-mbist_soc``, 655 s to build and 60 s, 116 s and 44 s
       to run
   * - SRAM BIST reset from X in Icarus Verilog: ``rst_n`` and
       ``repair_rst_n`` low for four cycles, idle APB fields and
       ``mem_rdata`` at X
     - platform UDP
     - every control output is 0 or 1 and at its reset value from the first
       cycle after the reset takes effect, every repair output from the
       second, and both through the 64 idle cycles after reset. The status,
       memory and repair registers and the head of the empty fail log read
       their reset values, before and after a pop. Before the first edge, 23
       control and repair output bits of the small netlist and 111 of the SoC
       netlist are X.
     - ``make gate-test-mbist_small``, 11 s; ``make gate-test-mbist_soc``, 56 s
   * - Trace of every output in every cycle under the platform's model and
       under the plain model, small SRAM BIST netlist, Icarus Verilog
     - both
     - the two traces are equal in all 11,304 cycles, X included. The repair
       session ends ``REPAIRED`` with spare row 0 on row 9 and spare IO 0 on
       bit 17, and the go/no-go session that follows passes.
     - ``make gate-flop-compare``, 67 s (platform) and 42 s (plain)
   * - Streaming-scan top-level tests ``compare_basic``, ``mixed_modes``,
       ``abort_phases`` and ``reset_mid`` (``GATE_SSN_TESTS``), seed 1, in
       Verilator, every flop starting from a random value, every output word,
       the core side and the results against the reference model
     - plain
     - all four pass on both netlists. They run 3, 3, 8 and 4 sessions, of
       867, 837, 2,387 and 1,108 cycles on the small netlist and of 1,380,
       1,287, 3,517 and 1,611 cycles on the SoC netlist.
     - ``make gate-test-ssn_small``, 213 s to build and under 1 s per test;
       ``make gate-test-ssn_soc``, 246 s to build and under 1 s per test
   * - Streaming-scan reset from X in Icarus Verilog: ``rst_n`` low for four
       cycles with ``ssn_in_valid`` high, ``ssn_in_data``, ``chan_out`` and
       the idle APB fields at X
     - platform UDP
     - ``ssn_out_valid``, ``scan_en``, ``shift_en``, ``capture_en``,
       ``ssn_active``, ``done``, ``pass``, ``fail``, ``irq``, ``pready``,
       ``pslverr`` and ``chan_in`` are 0 or 1 and at their reset values in
       every checked cycle from the first after the reset takes effect. Every
       register reads its reset value, the read beyond the build is refused,
       and every word sent through the idle network leaves unchanged after
       ``NETWORK_LATENCY`` cycles (26 words on the small netlist, 52 on the
       SoC netlist). Before the first edge, 22 control output bits of the small
       netlist and 64 of the SoC netlist are X. The other 20 ``chan_in`` bits
       of the SoC netlist, above the lanes of hosts 2 and 3, are tied to 0.
     - ``make gate-test-ssn_small``, 7 s; ``make gate-test-ssn_soc``, 18 s

The tests ``golden`` (seed 1) and ``lbist_random`` (seed 2) also passed on a
small-build netlist of an earlier version of the RTL, run with
``make gate-sim-small GATE_TEST=golden GATE_SEED=1`` and
``make gate-sim-small GATE_SEED=2`` while Verilator still used the platform's
flop model. The four streaming-scan tests also pass with seed 2 on both
netlists (``make gate-sim-ssn_small GATE_SEED=2`` and ``make gate-sim-ssn_soc
GATE_SEED=2``). With the APB idle after reset, ``prdata`` is zero. ``chain_si``
stays X, because its flops have no reset and load only in a shift pulse. The
interface specification defines ``chain_si`` only in shift-pulse cycles. The
SRAM BIST log entries have no reset either and stay X in the reset check while
the head of the empty log reads zero. The streaming-scan bus data flops have no
reset, so ``ssn_out_data`` stays X while ``ssn_out_valid`` is low after reset.
The interface specification defines it only while ``ssn_out_valid`` is high.
Neither simulator checks the cell models' timing. Icarus Verilog warns that it
does not support ``ifnone`` with an edge-sensitive path, three times in the
model of ``DFFASRHQNx1``, which the netlists do not use.

To show that the checks can fail, four deliberate test bugs were applied by
hand to copies of the netlists under ``build/`` and run with the same
testbenches. They are not part of ``make gate-test``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Deliberate test bug
     - Result
   * - Data input of the MISR flop ``signature[10]`` inverted
     - ``lbist_random`` seed 1 fails at the first signature read (cycle
       2,850, ``SIG_LO`` ``0xd76f3b12`` for ``0x338d59fb``)
   * - Flop of ``scan_en[3]`` fed from its own output, so reset cannot clear it
     - the reset check fails with ``scan_en[3]`` at X in every checked cycle
   * - Streaming-scan small netlist, data input of the flop of
       ``ssn_out_data[3]`` inverted
     - ``compare_basic`` seed 1 fails at the first word out of the network
       (cycle 15, ``0x7674`` for ``0x767c``)
   * - Streaming-scan small netlist, flop of ``scan_en[1]`` fed from its own
       output
     - the reset check fails with ``scan_en[1]`` at X in every checked cycle
