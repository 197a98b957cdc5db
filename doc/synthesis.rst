Synthesis and timing
====================

``make synth`` synthesizes the large build with the stock OpenROAD flow on the
ASAP7 PDK and times the netlist. It reads the files of ``rtl/rlb_files.f``
(without the checkers and without the behavioural RAM models of
``dv/models/``) with the parameters of ``rtl/rlb_large.f`` and the top
``rlb_top``. The flow's configuration is ``syn/config.mk``, the constraints are
in ``syn/constraint.sdc``, and the timing report is written by
``syn/timing.tcl``. Everything the flow writes goes to ``build/syn/``, and the
summary is ``build/syn/reports/asap7/rlb_large/base/1_synth_timing.rpt``. The
target fails on any negative setup slack at the slow corner or hold slack at
the fast corner, and also when the netlist has no mask-table macro or one of
the path groups listed below finds no path.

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
     - Maximum delay (ps)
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
     - 10
   * - ``chain_si``, ``scan_en``, ``cut_clk_en``, ``bist_active`` (out)
     - first flop of each CUT chain, scan-enable trees, the CUT's clock gates,
       the chip's test muxes
     - 1,125.6
     - 30
   * - ``chan_out`` (out)
     - pads
     - 1,125.6
     - 30

The minimum input delay is the clock-to-output time of the driving flop at the
fast corner, with no credit taken for the wire. The minimum output delay is the
hold time of the receiving flop (10 ps). For ports into the CUT it also covers
20 ps of clock-gate insertion delay, because the CUT's flops are clocked
through the chip's clock gates and can see the edge later than the block does.
The channel ports assume that the chip registers them at the pads in the same
clock. ``scan_en`` is constrained as a single-cycle path, which is stricter
than the interface specification asks of the integrator. Inputs are driven by
a ``BUFx2`` cell, and every output carries 2 fF.

Results
~~~~~~~

Measured by ``make synth`` on two cores of a machine that was running other
jobs. Synthesis took 682 s and timing 48 s.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Large build
   * - Standard cells
     - 66,395
   * - Flops
     - 10,914
   * - Macros (``fakeram7_64x256``)
     - 4
   * - Standard-cell area
     - 9,361 um\ :sup:`2`
   * - Macro area
     - 6,224 um\ :sup:`2`
   * - Worst setup slack, slow corner
     - +601.3 ps
   * - Failing setup endpoints, slow corner
     - 0
   * - Worst hold slack, fast corner
     - +13.7 ps
   * - Failing hold endpoints, fast corner
     - 0

.. list-table:: Flops per unit
   :header-rows: 1

   * - Unit
     - Flops
   * - ``rlb_chain_if``
     - 2,100
   * - ``rlb_regfile``
     - 5,929
   * - ``rlb_pattern_gen``
     - 1,374
   * - ``rlb_compactor``
     - 1,140
   * - ``rlb_capture_seq``
     - 128
   * - ``rlb_session_ctrl``
     - 172
   * - ``rlb_misr``
     - 65

The worst setup path of the whole design is now a path between flops, the
start check in the session controller. The flop-to-port paths of the outputs
into the CUT and the pads follow at +645.9 ps. The table lists the worst paths
between flops at the slow corner, one for each pair of start and end
registers. Logic depth counts the cells between the two flops.

.. list-table::
   :header-rows: 1
   :widths: 10 8 30 30 22

   * - Slack (ps)
     - Depth
     - Start
     - End
     - Unit
   * - 601.3
     - 24
     - ``cfg.cfg[279]``
     - ``start``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 602.2
     - 24
     - ``cfg.cfg[279]``
     - ``seed_load``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 602.9
     - 24
     - ``cfg.cfg[279]``
     - ``causes_q[9]`` (``warmup``)
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 703.5
     - 22
     - ``cfg.cfg[279]``
     - ``gap_span_q[7]``
     - ``rlb_regfile`` to ``rlb_session_ctrl``
   * - 819.2
     - 22
     - ``lead_count[1]``
     - ``shift_left[10]``
     - ``rlb_pattern_gen``
   * - 903.1
     - 18
     - ``addr_q[10]``
     - ``seed_table[0][185]``
     - ``rlb_regfile``
   * - 905.2
     - 20
     - ``busy_q``
     - ``phase_index_q[24]``
     - ``rlb_session_ctrl``
   * - 913.0
     - 18
     - ``addr_q[10]``
     - ``seed_table[0][217]``
     - ``rlb_regfile``

The start check is the longest logic in the block. In the check cycle the
shadowed domain enables are counted, the count is multiplied by the pulses per
domain and the gaps by the stagger gap, the settle time and shift divider are
added, and the sum is compared with the warm-up span (itself a product of the
warm-up and the shift divider). The result sets ``causes_q``, ``start_q`` and
the first seed load. It leaves about a third of the cycle. The lead to the
first warm-up step registers the check's two sums in ``gap_span_q`` and
``warmup_span_q`` (+703.5 ps) and subtracts them one cycle later, so no net on
the check's worst path drives a flop of the lead. The pattern generator has no
copy of this arithmetic. Subtracting in the check cycle instead was measured at
+551.6 ps for the check. The check's slack moves by about 10 ps from one
synthesis to the next with changes elsewhere in the block: a change to the
register file's APB setup logic alone moved it from +611.8 ps to +603.7 ps.

The paths through the mask table, the ring and the compactor are given below,
each as the worst path of its group. A path from a macro starts at the macro's
clock pin and includes its 218 ps read.

.. list-table::
   :header-rows: 1
   :widths: 34 10 8 48

   * - Path group
     - Slack (ps)
     - Depth
     - Worst path
   * - Mask read into the active mask register
     - 1,562.0
     - 3
     - macro 3 ``rd_out`` to ``active_mask_q[1023]``
   * - Mask read-modify-write (read data merged into write data)
     - 1,530.6
     - 3
     - macro 1 ``rd_out`` to macro 1 ``wd_in[167]``
   * - Mask read into the register read data
     - 1,412.7
     - 7
     - macro 2 ``rd_out`` to ``rdata_q[0]``
   * - Macro address and enables
     - 1,407.8
     - 5
     - ``clear_q`` to macro 0 ``addr_in[0]``
   * - Ring step, between flops
     - 1,190.2
     - 12
     - ``prpg_state[26]`` to ``prpg_state[0]``
   * - Injectors into the ring
     - 1,289.3
     - 11
     - ``chan_q[4]`` to ``prpg_state[0]``
   * - Ring into the phase shifter
     - 1,257.2
     - 10
     - ``prpg_state[2]`` to ``ps_data[225]``
   * - Active mask into the compactor trees
     - 1,431.8
     - 8
     - ``active_mask_q[544]`` to ``comp_data_q[0]``
   * - Unload flops into the compactor trees
     - 1,439.5
     - 7
     - ``so_data[128]`` (``rlb_chain_if``) to ``comp_data_q[0]``
   * - Hold at the macro inputs, fast corner
     - +33.1
     - 1
     - ``access_state_q[1]`` to macro 0 ``we_in``
   * - Hold from the macro outputs, fast corner
     - +185.8
     - 2
     - macro 2 ``rd_out`` to macro 2 ``wd_in[15]``

Limits of these figures
~~~~~~~~~~~~~~~~~~~~~~~

The 64-entry signature history is 4,096 of the register file's flops. The
design has more than 40,000 cells, so a layout run would take it unit by unit
or at reduced sizes. The clock is ideal and wires are not estimated, so the
slacks show the logic only. The mask-table macros sit across the die from
many of the 1,024 active-mask flops and compactor inputs, so their wires
matter more than at any other path here, and a layout must time them again.
The macro timing comes from one typical view and is not scaled to either
corner. The hold margins at the ``chain_so`` inputs (+13.7 ps) and at the
macro inputs (+33.1 ps against a 50 ps hold requirement) are small before the
clock tree is built. OpenSTA warns (STA-1111) that the XOR, XNOR and
half-adder arcs of the fast-corner library, which is a later release than the
slow-corner one, do not match the slow corner's arcs, and (STA-1140) that the
macro library is read a second time for the fast corner. Hold through those
cells was not checked separately.
