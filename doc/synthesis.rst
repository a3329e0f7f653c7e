Synthesis and timing
====================

``make synth`` takes the full-size ``ysl_top`` through the stock OpenROAD-flow-scripts flow on the IHP SG13G2 platform: synthesis, floorplan, timing-driven global placement, ``repair_design``, detailed placement and the clock-tree stage ``4_cts``, which builds the clock tree and runs ``repair_timing`` for setup and hold. It then times the result in OpenROAD with wire parasitics estimated from the placement and propagated clocks, setup and hold at both the slow and the fast corner. It is not part of ``make test``. It needs ``FLOW_HOME`` (the ``flow`` folder of OpenROAD-flow-scripts) and ``PDK_ROOT`` (the folder that holds ``ihp-sg13g2``), and writes everything under ``build/syn/<top>``. ``SYN_CORES`` sets the threads given to the flow (4 by default), and ``YSL_TOP`` names a unit to synthesize alone (``make synth YSL_TOP=ysl_qos``).

The target fails when setup or hold slack is negative at the slow or the fast corner, when a path between two clocks has no max-delay bound, when a design with more than one clock shows no path between two clocks, when ``check_setup`` reports a problem, or when a report is missing or cannot be read. Reading the SDC stops the flow when a crossing group finds no cell (see `Timing exceptions`_). The pins over their maximum slew or capacitance are counted and listed, but they fail only a routed layout (``make pnr``), because the flow repairs slew and capacitance once more after global routing. Routing is not run (see `Layout`_).

Flow
----

``syn/synth.sh`` runs these steps, each a call of the flow's own Makefile with ``syn/config.mk``:

#. ``synth``: Yosys with the slang frontend.
#. In the background, a second synthesis of the flow's elaborated design (``1_1_yosys_canonicalize.rtlil``) that keeps every module (``syn/hier_stat.tcl``), for the cell count of each unit. The flow's netlist is flat and its combinational cells have generated names, so it cannot be split by unit.
#. The fanout report (``syn/fanout.tcl``) on ``1_synth.odb``, before any buffer is removed or inserted.
#. Floorplan, macro placement, tap cells, power grid, timing-driven global placement without and with pins, ``repair_design``, detailed placement and ``4_cts`` (clock tree, detailed placement, ``repair_timing`` for setup and hold, detailed placement again), up to ``4_cts.odb``.
#. Static timing (``syn/sta.tcl``) on ``4_cts.odb`` with ``set_propagated_clock`` and ``estimate_parasitics -placement``.
#. ``syn/summary.py``, which reads every report, prints the figures below and sets the exit status.

The environment variable ``YSL_SRC`` can point the flow at another source tree, such as a clean export of a commit, while the scripts and settings come from the work tree.

The summary gives the cells and area of the synthesized netlist and of the placed design after ``4_cts``, the cells and area of every unit from the hierarchical synthesis, the flops of every unit in the placed design, WNS, TNS and failing endpoints per clock and per unit for setup and hold at both corners, the endpoints and worst setup slack of the clock crossings per corner and clock pair, and the ten largest nets before repair. The hierarchical count is mapped by ABC without a delay target, so it holds no ABC buffers and takes no part in the flat netlist's optimization across unit ports. It is a measure of each unit's own logic, and its total is not the flow's cell count.

Settings
--------

``syn/config.mk`` sets the slang frontend, the defines ``YSL_SYNTH_MACROS`` and ``YSL_SYNTH_CELLS`` (RAM wrappers map to the PDK SRAM macros, clock gates to ``sg13g2_lgcp_1``), ``CORNERS = slow fast`` and ``HOLD_SLACK_MARGIN = 0.2``. Every macro size the RAM wrappers can pick is listed in ``ADDITIONAL_LEFS``, the three ``ADDITIONAL_*_LIBS`` and ``ADDITIONAL_GDS``, referenced where they lie in the PDK.

``SYNTH_ARGS`` is ``-noabc -nofsm``. FSM extraction is off because it had not finished on ``ysl_top`` after 15 minutes, so state registers keep their RTL encoding. Note that the flow still maps the netlist with ABC after ``synth``, so ``-noabc`` only keeps ABC out of the generic synthesis steps. Synthesis is flat. Flops keep their RTL names, but combinational cells get generated names, which is why the placed design is counted by flops per unit and the cells per unit come from the hierarchical synthesis.

The platform marks ``sg13g2_lgcp_1`` as ``dont_use``. That only stops the tools from choosing it, and the instances placed by ``ysl_clock_gate`` are kept.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 50 for ``ysl_top``, 20 for ``ysl_bond``, 35 for every other unit laid out alone
     - The flow sizes the core from the synthesized area, which still holds ABC's ``sg13g2_buf_1`` buffers (about a sixth of it). Once they are removed ``ysl_top`` fills about 43% of its core, a third of its cell area is SRAM macros, and ``make synth`` does not route it. A unit laid out at 50% (``ysl_lane``) filled 67% of its core after the clock tree and the hold buffers, and the detailed router left over 14,000 shorts and spacing faults on ``Metal2`` and ``Metal3`` after its first pass. Bond carries far more wire than cells (the deskew and the striping): at 35% its global routing used about 60% of ``Metal2`` and ``Metal3``.
   * - ``CORE_ASPECT_RATIO``
     - 1
     - No pin-side constraint exists yet.
   * - ``MACRO_PLACE_HALO``
     - 30 um by 30 um
     - Room for pin access and buffers beside each macro, smaller than the platform's 40 um because 24 macros share the core.
   * - Macro placement
     - automatic (``rtl_macro_placer``)
     - No hand placement exists. The netlist is flat, so the placer has no module hierarchy to group by.
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - Removes the ABC buffers at once (see `Tie cells and ABC buffers`_). The flow's alternative, setup repair on the unplaced netlist, was not tried, because it would work on about 12,500 failing endpoints before any wire is known.
   * - ``GPL_TIMING_DRIVEN``
     - 1
     - Global placement weighs the critical nets.
   * - ``GPL_ROUTABILITY_DRIVEN``
     - 0 for ``ysl_top``, 1 for a unit laid out alone
     - Routability-driven placement helps the router on a unit, which ``make pnr`` routes. ``ysl_top`` is not routed, and its global placement is shorter without it.
   * - ``SKIP_CTS_REPAIR_TIMING``
     - 0 (the flow's default)
     - ``4_cts`` runs ``repair_timing`` for setup and hold after the clock tree, so the timing is the one the flow can reach before routing.
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
     - The platform grid has no macro grid (see below).
   * - ``PRE_RESIZE_TCL``
     - ``syn/resize.tcl``
     - Lifts the case on ``cg_test_en`` for the ``repair_design`` after global placement, so that its net and its inverted copy get buffer trees (see `Timing exceptions`_).
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/repair.tcl``
     - ``repair_timing`` may insert buffers up to 50% of the instance count, where the resizer stops at 20% by default (RSZ-0060). The hold buffers of ``ysl_mgmt`` alone pass 20%, because its 1,254 output ports must each be held 0.7 ns past the edge (see `Results`_).
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 4 -min_distance_in_tracks`` for ``ysl_vcbuf`` and ``ysl_bond``, the flow's default for the others
     - vcbuf and bond alone have 1,921 and 1,628 ports, which the pin placer by default packs where their logic sits: the vcbuf pins on the edge beside the SRAM macros, the bond pins near one corner. Four tracks apart they spread over more of the die edge.
   * - ``FASTROUTE_TCL``
     - ``syn/fastroute.tcl``
     - Global routing reserves 50% of ``Metal2``, 40% of ``Metal3`` and 20% of ``Metal4`` and ``Metal5``, where the platform reserves 5%, so that the longer nets leave the two layers on which the cell pins are reached (see `Layout results`_).
   * - ``GLOBAL_ROUTE_ARGS``
     - ``-congestion_iterations 100 -congestion_report_iter_step 5 -verbose``
     - Up to 100 rounds of rip-up and reroute, where the flow's default is 30. Global routing still stops with an error on any overflow left.

Power grid
----------

``syn/pdn.tcl`` is the platform's grid (``TopMetal1`` and ``TopMetal2`` ring and stripes, ``Metal1`` rails) with a grid for the SRAM macros added. The macro supply pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` are vertical ``Metal4`` bars. They are joined to ``VDD`` and ``VSS`` by global connections, and horizontal ``Metal5`` stripes (2.2 um wide, 20 um pitch) cross them and meet the ``TopMetal1`` stripes of the core grid. The smallest macro is 74 um high and gets three stripes. On a trial with two macros, ``check_power_grid`` found every macro connected. It also flags the standard cells, which are not yet legalized onto their rows at that stage, so the check is not part of ``make synth``.

Constraints
-----------

``syn/constraints.sdc`` is the one SDC for synthesis and layout, for ``ysl_top`` and for a unit alone. It finds each clock and port group by port name and leaves out what the design does not have.

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``clk``
     - ``clk``
     - 10.417 ns (96 MHz)
   * - ``tx_lane_clk``
     - ``tx_lane_clk``
     - 12.8 ns (78.125 MHz)
   * - ``rx_lane_clk0`` to ``rx_lane_clk3``
     - ``rx_lane_clk[0]`` to ``rx_lane_clk[3]`` (``rx_lane_clk`` of a single ``ysl_lane`` is lane 0)
     - 12.7987 ns (78.1328 MHz)

A recovered clock follows the far end's transmitter and may run up to 100 ppm fast, so it is timed at 12.8 ns divided by 1.0001.

Every port has a maximum and a minimum delay relative to its own clock. The maximum is 30% of that clock's period for inputs and outputs. The minimum input delay is 0.2 ns (an outside flop's clock to Q), and the minimum output delay is -0.2 ns (an outside flop's hold time). The core-clock ports add the chip skew below to each of these. Inputs are driven by ``sg13g2_buf_4`` and outputs carry 10 fF. For a unit alone the same budgets stand for the units around it.

The delays of the core-clock ports count from the clock as it reaches one of the block's own flops, the ``rst_n`` entry flop (``rst_n_reg``), at each corner (``-reference_pin``). The chip balances its clock tree against the block's insertion delay, so the chip flops that drive and take these ports see the edge when the block's flops do, and not when it enters ``clk``. We allow the chip 0.5 ns of skew either way against that edge (``core_skew``), so the core-clock budgets are 0.5 ns wider: a maximum of 3.625 ns, and minimums of -0.3 ns in and -0.7 ns out. Counted from the ``clk`` port instead, an input would launch about one insertion delay (2.3 to 2.8 ns at the fast corner) before its capture flop sees the clock, and hold repair would have to fill that gap on every input path. A unit alone takes its first ``clk`` flop by name as the reference. The PHY ports count from their clock as it enters its port. The PHY launches and takes the lane data on the lane clock that it drives into the block, and ``phy_ready`` and ``phy_sigdet`` keep their nominal budget on ``clk`` (see exceptions).

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
   * - ``tx_lane_rst_n``, ``phy_tx_data``, ``phy_tx_k``
     - ``tx_lane_clk``
   * - ``rx_lane_rst_n[i]``, lane *i* bits of ``phy_rx_data``, ``phy_rx_k`` and ``phy_rx_err``
     - ``rx_lane_clk``\ *i*
   * - ``phy_ready``, ``phy_sigdet``
     - ``clk`` (see exceptions)
   * - every other input and output except ``cg_test_en``
     - ``clk``

Timing exceptions
-----------------

The six clocks are unrelated, and every path between two of them ends in a lane: at the first flop of a ``ysl_sync`` (``meta_reg``) or, for the data rows of a ``ysl_async_fifo``, at the register on the read side. Each of these paths has a setup bound of its own, set with ``set_max_delay -ignore_clock_latency``, which is OpenSTA's form of ``-datapath_only``. The bound counts the data path from the launching flop's clock pin and leaves out both clock trees. Hold between two clocks is a false path, because a synchronizer flop may take either value and a FIFO row is not written again until its read has come back through the pointer synchronizer.

A path between two clocks that no bound covers is timed against the nearest edges of the two clocks, and ``syn/sta.tcl`` lists it as unbounded in ``sta/crossings.txt``, so it fails the target. Each group below is expected wherever both of its clocks exist, in ``ysl_top`` and in ``ysl_lane`` alone, and reading the SDC stops with an error when its pattern matches no cell. A unit with the core clock only has no crossing.

.. list-table::
   :header-rows: 1

   * - Crossing in each lane
     - From, to
     - Bound
     - Reason
   * - Clock-compensation FIFO rows (``u_ccfifo``, ``g_row[].data_reg``)
     - ``rx_lane_clk``\ *i* to ``clk`` (``entry_reg``)
     - 20.834 ns, two ``clk`` periods
     - A row is written in the cycle its Gray pointer moves, and the read side uses it no sooner than three read edges after the pointer is first sampled. Two periods leave one for the skew between the two clock trees.
   * - TX FIFO rows (``u_txfifo``, ``g_row[].data_reg``)
     - ``clk`` to ``tx_lane_clk`` (the PHY output register)
     - 25.6 ns, two ``tx_lane_clk`` periods
     - As above
   * - Gray pointers of both FIFOs, both ways (``u_rd_ptr_sync``, ``u_wr_ptr_sync``)
     - ``clk`` to a lane clock and back
     - 10.417 ns, the shorter period
     - Bits of consecutive pointer values must not overtake one another.
   * - Flush flags of both FIFOs, both ways (``u_rd_link_sync``, ``u_wr_link_sync``)
     - ``clk`` to a lane clock and back
     - one period of the capture clock (10.417 ns into ``clk``, 12.8 ns into ``tx_lane_clk``, 12.7987 ns into ``rx_lane_clk``\ *i*)
     - A side zeroes its pointer in the cycle it raises its flag, and the flag synchronizer is one stage shorter than the pointer's. Within one capture period the flag closes the other side no later than the first bit of the pointer's jump to zero shows.
   * - TX mode word (``u_tx.u_mode_sync``)
     - ``clk`` to ``tx_lane_clk``
     - 12.8 ns
     - The lane TX side takes a new mode after two equal samples, which rules out a torn value only while every bit of a change lands within one sample period.
   * - RX error count (``u_ctrl.u_err_sync``)
     - ``rx_lane_clk``\ *i* to ``clk``
     - 10.417 ns
     - Gray coded, as the pointers
   * - Lane status (``u_ctrl.u_rx_sync``)
     - ``rx_lane_clk``\ *i* and ``tx_lane_clk`` to ``clk``
     - 10.417 ns
     - Levels launched together are seen at most one cycle apart.
   * - RX controls (``u_rx.u_ctrl_sync``)
     - ``clk`` to ``rx_lane_clk``\ *i*
     - 12.7987 ns
     - As above

Two more exceptions concern ports and scan:

- ``phy_ready`` and ``phy_sigdet`` come from the PHY with no relation to any clock here. The path from these ports to the first flop of their synchronizer (``u_phy_sync``, ``meta_reg``) is a false path. They still have a budget on ``clk``, so any other load of these ports would be timed.
- ``cg_test_en`` is a static case at 0. It only opens every clock gate for scan and is tied low in operation. The resizer never buffers a net that case analysis holds constant, and up to run 13 this net (489 loads) and its inverted copy were left unbuffered with slews of about 43 ns, which the timer carried onto the clock-gate enables. ``syn/resize.tcl`` therefore lifts the case for the ``repair_design`` after global placement, which then builds both buffer trees. Every other step and every timing report reads the SDC with the case.

Nothing else is cut. The reset ports are timed like any other input. Runs 1 to 5, which timed the unbuffered netlist, cut the paths from the reset ports in the timing script only.

Reports
-------

.. list-table::
   :header-rows: 1

   * - File under ``build/syn/<top>``
     - Contents
   * - ``fanout.txt``
     - The twenty largest nets before repair and every core-clock net over 64 loads, with driver and unit
   * - ``hier_stat.json``
     - Cells and area of every module of the hierarchical synthesis, submodules included (Yosys ``stat -json -hierarchy``)
   * - ``sta/<check>_<corner>_groups.txt`` (``setup`` or ``hold``, ``slow`` or ``fast``)
     - WNS per clock, and the clock crossings as the group ``path delay``
   * - ``sta/<check>_<corner>.txt``
     - The five worst paths of each group
   * - ``sta/<check>_<corner>_violators_<clock>.txt``
     - Every failing endpoint of that clock with its slack, crossing endpoints included
   * - ``sta/crossings.txt``
     - The clock periods, the endpoints and worst setup slack of each clock pair at each corner, and every unbounded crossing endpoint
   * - ``sta/setup_slow_<unit>.txt``
     - The three worst paths into each unit of ``ysl_top``, and ``setup_slow_ports.txt`` into the output ports
   * - ``sta/setup_slow_<unit>_from_flops.txt``
     - The same, leaving out paths that start at an input port (for reading only)
   * - ``sta/paths.txt``
     - The worst path of each report above, one line per stage
   * - ``sta/units.txt``
     - Cells, macros, area, die size and flops per unit after ``4_cts``
   * - ``sta/limits.txt``
     - Every pin over its maximum slew or capacitance (``report_check_types``)
   * - ``summary.txt``
     - What ``syn/summary.py`` prints

Layout
------

``make pnr`` lays out every unit alone. The full-size ``ysl_top`` holds about 258,000 cells after the clock tree, far past the 40,000 at which the requirements allow a block to be laid out unit by unit, and ``make synth`` times it whole. Each unit goes through the flow of ``make synth`` with the same ``syn/config.mk`` and ``syn/constraints.sdc`` and ``YSL_TOP`` naming the unit, and then on through global routing (with the flow's ``repair_design`` and ``repair_timing`` on the routed estimates), detailed routing, fill cells, OpenRCX extraction and the GDS (the flow's ``finish``). ``syn/pnr.sh`` then times the routed layout with ``syn/sta.tcl``, reading the extracted SPEF, with propagated clocks at both corners, and ``syn/summary.py`` sets the result. One ``ysl_lane`` with ``LANE_ID`` 0 stands for the four lanes, whose RTL differs only in the two lane bits of the lane control words.

A unit passes when:

- setup and hold slack are positive at the slow and the fast corner for every clock, every crossing has its bound and meets it, and ``check_setup`` reports nothing;
- every signal net with two or more pins has wires, and the detailed router's DRC report (``5_route_drc.rpt``) lists no violation;
- no pin is over its maximum slew or capacitance.

The ports of a unit carry the budgets of the SDC, which stand for the units around it. The paths between units, the reset entry flops and the PHY ports of ``ysl_top`` are timed by ``make synth`` at full size and are not routed.

After the units, ``make pnr`` runs the gate-level checks on the synthesized netlist of ``ysl_top`` from ``make synth`` (``1_2_yosys.v``), so ``make synth`` must run first:

- ``gate-reset``: Icarus with the PDK cell models (without their specify blocks) and the SRAM models starts the netlist from X, applies every reset as the specification gives it with idle inputs, and checks that every control output (readies, valids, the APB ready and error, ``irq``, ``phy_powerdown`` and the PHY TX words) is known in each of 20,000 core cycles after reset, and that the qualified outputs are known while their valid or ready is high. The same bench runs on the RTL first.
- ``gate-link``: the two-instance link testbench built by Verilator on the netlist runs ``two_lane_traffic`` seed 23, which checks every packet end to end against the reference model. Yosys writes the cell models from the liberty file and flattens them into the netlist, with a hand model of ``sg13g2_lgcp_1``, whose statetable Yosys cannot read. The SVA and bind checkers of ``dv/sva`` name RTL modules and are left out, so no design assertion runs and the clock-gate counts of the power tests are not available.

``PNR_UNITS`` lists the units (all eight by default), ``PNR_PARALLEL`` sets how many are laid out at once (4) and ``PNR_CORES`` the threads of each (2). Each unit writes ``build/pnr/<unit>/summary.txt`` and ``result``, and its reports in ``build/pnr/<unit>/sta`` as for ``make synth``, with ``routing.txt`` added. A unit that fails does not stop the others, and ``make pnr`` fails when any unit or gate-level check fails.

Layout results
~~~~~~~~~~~~~~

``make pnr`` has not yet passed. Its units were laid out from the tree of run 14 with the scripts and settings of the present flow copied in as they were added, one thread each, on a machine shared with other layouts. The 100 rounds of global routing were set after ``ysl_lane``, ``ysl_mgmt`` and ``ysl_qos`` had routed globally with the flow's 30 rounds and no overflow, which more rounds would not change, and ``ysl_txfrm`` was routed again from its clock tree with them. The runs were stopped at the end of the working time. The gate-level checks passed on the netlist of run 14.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Figures
   * - ``ysl_lane``
     - passed
     - 16,954 cells, die 898 x 898 µm. Setup ``clk`` +0.822 ns slow, +4.445 ns fast; lane clocks +6.124 ns or more. Hold ``clk`` +0.454 ns slow, +0.133 ns fast; lane clocks +0.187 ns or more. Crossings +9.164 ns or more. No unrouted net, no router DRC violation after 10 passes, no slew or capacitance violator. 2 hours 20 minutes.
   * - ``ysl_mgmt``
     - passed
     - 14,280 cells, die 701 x 701 µm. 2,589 hold buffers in ``4_cts`` for 1,112 endpoints, most of them output ports. Setup +2.560 ns slow, +5.077 ns fast. Hold +0.394 ns slow, +0.116 ns fast. No unrouted net, no router DRC violation after 22 passes, no slew or capacitance violator. 1 hour 55 minutes.
   * - ``ysl_qos``
     - passed
     - 15,283 cells, die 748 x 748 µm. Setup +0.674 ns slow, +4.378 ns fast. Hold +0.426 ns slow, +0.181 ns fast. No unrouted net, no router DRC violation after 28 passes, no slew or capacitance violator. 2 hours 30 minutes.
   * - ``ysl_retry``
     - not finished
     - Stopped in detailed routing after two passes, with 17,138 and then 6,089 violations.
   * - ``ysl_rxchk``
     - not finished
     - Stopped in detailed routing after its first pass, with 22,722 violations.
   * - ``ysl_txfrm``
     - fails in global routing
     - GRT-0116: an overflow of 125 remains after 100 rounds (59 after 30 rounds). Usage 39% of ``Metal2`` and ``Metal3``.
   * - ``ysl_bond``
     - fails in global routing
     - GRT-0116 at every core tried: an overflow of 6,972 at 35% with the pins packed, 5,726 at 35% with the pins four tracks apart and 4,480 at 20%, each near the corner where the lane ports sit. At 35% it used about 60% of ``Metal2`` and ``Metal3``.
   * - ``ysl_vcbuf``
     - not finished
     - At 50% global routing failed on congestion (an overflow of 12,357) along the bottom edge, where 1,159 of its 1,921 pins sat between the SRAM macros. The run at 35% with the pins four tracks apart was stopped during the rip-up rounds of global routing, which it ran with the flow's 30 rounds, as it started before the 100 rounds were set.

Before ``syn/fastroute.tcl``, global routing left ``Metal4`` and ``Metal5`` nearly empty, and the first detailed routing pass on ``ysl_lane`` left 14,631 violations at a core of 50% and 14,434 at 35%, nearly all shorts and spacing faults on ``Metal2`` and ``Metal3``. With it, the first pass left 7,953, and ten passes cleared them.

Results
-------

The timing figures in the README come from run 14, the present flow on the present RTL and constraints. Runs 9 to 14 are full-size runs through ``4_cts``. Runs 6 and 7 were made with an earlier flow and runs 1 to 5 timed the netlist without placement, and their figures are kept for the trend only.

The present flow and constraints have also been run on a unit alone, ``make synth YSL_TOP=ysl_qos SYN_CORES=1`` on ``837a9ec``, which took 3 minutes and passed. The reference flop of that run is ``before_reg[0]``, the first ``clk`` flop by name.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``ysl_qos`` alone
   * - Cells and area after synthesis
     - 12,050, 0.178 mm²
   * - Cells and area in the hierarchical count
     - 9,651, 0.148 mm²
   * - Cells and area after ``4_cts``
     - 15,155, 0.222 mm², die 631 um by 631 um
   * - Flops
     - 1,405
   * - Setup WNS ``clk``, slow and fast corner
     - +0.679 ns, +4.337 ns
   * - Hold WNS ``clk``, slow and fast corner
     - +0.480 ns, +0.201 ns
   * - Worst path to an output port, slow corner
     - ``slot_now[0]`` through three hold delay cells, slack +4.060 ns

``make synth YSL_TOP=ysl_mgmt SYN_CORES=1`` on the same commit stops in ``4_cts``. Its hold repair starts from 1,343 endpoints below the 0.2 ns margin. Of the worst endpoints named at its 186 logged steps, 175 are output ports (the configuration of every unit and the APB read data), worst -0.541 ns at ``s_apb_prdata[8]``, because the 0.7 ns outside hold time with the skew is longer than the clock to Q of the flop behind each port. It ends with RSZ-0064 ("Unable to repair all hold checks within margin") and RSZ-0060 ("Max buffer count reached") after 2,331 buffers, the resizer's buffer limit, with its worst endpoint at +0.122 ns, short of the margin. In ``ysl_top`` only the APB read data among them are ports. The flow now lets the resizer insert buffers up to half the instance count (``syn/repair.tcl``), and in ``make pnr`` the hold repair of ``ysl_mgmt`` inserted 2,589 buffers and met its margin (see `Layout results`_).

Runs 6 and 7 below were made with the earlier flow, which stopped after ``repair_design`` (the stage ``3_4_place_resized``), placed without timing and timed with ideal clocks. They are kept as the starting point of the timing work.

Every run was made on a clean export of the commit named, without the uncommitted changes of any work tree, with six threads. Slack is at the slow corner (1.08 V, 125 C) for setup and at the fast corner (1.32 V, -40 C, SRAM macros at -55 C) for hold.

Run 6 took 69 minutes (synthesis 16, floorplan 4, macro placement 13, the two global placements 6 and 14, ``repair_design`` 9, timing 6). Its fanout and timing reports were then made again on the same netlists with the scripts of run 7, which added the driver inputs, the reports from flops and the net names, and its slack and endpoint figures did not change. Run 7 was ``make synth`` of that time and took 72 minutes (synthesis 13, floorplan 5, macro placement 11, global placement 7 and 19, ``repair_design`` 11, timing 3).

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 6 (``3dc62dc``)
     - Run 7 (``383a5ca``)
   * - Cells after synthesis (of which ``sg13g2_buf_1``)
     - 343,764 (166,871)
     - 341,063 (165,675)
   * - Area after synthesis, macros included
     - 7.35 mm²
     - 7.34 mm²
   * - ABC buffers removed, tie cells added
     - 185,164, 42,704
     - 183,808, 42,902
   * - Buffers added by ``repair_design`` (nets), cells resized
     - 26,988 (5,205), 257
     - 27,161 (5,468), 241
   * - Cells after ``repair_design``, macros included
     - 230,316
     - 229,344
   * - Area after ``repair_design``, macros included
     - 6.52 mm²
     - 6.53 mm²
   * - Die (the 24 macros take 2.48 mm²)
     - 3.87 mm by 3.87 mm
     - 3.87 mm by 3.87 mm
   * - Flops
     - 39,155
     - 39,353
   * - Setup WNS and TNS ``clk``
     - -17.36 ns, -53,768 ns
     - -16.84 ns, -68,426 ns
   * - Setup WNS and TNS ``tx_lane_clk``
     - -0.74 ns, -24.0 ns
     - -1.40 ns, -48.1 ns
   * - Setup WNS ``rx_lane_clk0`` to ``3`` (no TNS)
     - 3.08, 3.44, 3.23, 2.29 ns
     - 2.46, 2.62, 0.03, 3.47 ns
   * - Hold WNS and TNS ``clk``
     - -0.22 ns, -37.0 ns
     - -0.24 ns, -27.5 ns
   * - Hold WNS and TNS ``tx_lane_clk``
     - -0.02 ns, -0.22 ns
     - -0.04 ns, -2.50 ns
   * - Hold WNS ``rx_lane_clk0`` to ``3`` (no TNS)
     - 0.16 to 0.17 ns
     - 0.17 ns

Flops and failing endpoints per unit follow. The lanes are counted together. The ports row holds the output ports, and top holds the three flops outside the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops, run 7
     - Failing setup endpoints ``clk``, runs 6 and 7
     - Worst setup slack, ns, runs 6 and 7
   * - vcbuf
     - 9,849
     - 3,223, 1,852
     - -13.97, -13.73
   * - qos
     - 282
     - 281, 227
     - -7.11, -5.69
   * - txfrm
     - 2,313
     - 1,801, 1,797
     - -10.94, -10.88
   * - retry
     - 4,634
     - 522, 1,013
     - -10.68, -6.94
   * - rxchk
     - 7,022
     - 748, 558
     - -6.37, -7.52
   * - bond
     - 801
     - 491, 519
     - -15.03, -13.29
   * - mgmt
     - 1,550
     - 1,522, 1,542
     - -5.47, -5.67
   * - lanes
     - 12,899
     - 4,982, 5,495
     - -17.36, -16.84
   * - lanes on ``tx_lane_clk``
     - 
     - 80, 107
     - -0.74, -1.40
   * - top
     - 3
     - 3, 3
     - -3.76, -3.57
   * - ports
     - 
     - 10, 20
     - -4.04, -4.29

The earlier runs timed the synthesized netlist without placement, buffers or wires, and cut the paths from the reset ports. Their figures are kept for the trend only.

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Cells
     - Setup WNS ``clk``
     - Failing endpoints ``clk``
   * - 1
     - ``9a3ea66``
     - 286,316
     - -43.29 ns
     - 4,286
   * - 2
     - ``b9a69e0``
     - 294,236
     - -95.34 ns
     - 4,847
   * - 3
     - ``7c923de``
     - 325,201
     - -58.59 ns
     - 9,592
   * - 4
     - ``8ec1cf0``
     - 324,987
     - -44.46 ns
     - 9,770
   * - 5
     - ``d1ea207``
     - 344,656
     - -38.58 ns
     - 12,576

Run 8
-----

Run 8 is ``make synth`` on ``3a6cb36``, an intermediate merge of the units after the rework that registers every unit output, reset and configuration input. It was stopped in timing-driven global placement (``3_3_place_gp``) after about 90 minutes on four threads, so it has no placed, clock-tree or hold figure. Its synthesis step gave 339,743 cells, 7.76 mm² with the macros, and 44,993 flops. Before repair the largest fanout net is ``cg_test_en`` (507 loads, a constant in operation), then txfrm's ``back_valid`` (219) and the ``ln_rx_pop`` bits of bond (176 to 209 loads per bit). In run 7 ``rst_n`` alone had about 3,000.

We timed the synthesized netlist (``1_2_yosys.v``) by hand with OpenSTA at the slow corner with the constraints of ``syn/constraints.sdc``, without wires or placement, as runs 1 to 5 were timed. ``clk`` has WNS -2.11 ns and TNS -258 ns, against -38.58 ns in run 5. The worst path runs between two read pointers of a lane clock-compensation FIFO (``u_ccfifo.g_bank[].u_fifo.rd_bin_reg``). ``tx_lane_clk`` meets with 2.49 ns and the recovered lane clocks with more than 5 ns. These slacks leave out every wire, so they bound what placement can reach from above.

Run 9
-----

Run 9 is ``make synth`` on ``93c4767``, with every unit reworked so that its outputs, resets and configuration inputs come from flops. It is the first run through the clock tree and ``repair_timing``. It took 126 minutes on four threads of a machine that other builds kept busy (synthesis 15, floorplan and macro placement 33, the two global placements 6 and 27, ``repair_design`` 10, detailed placement 10, ``4_cts`` 16, timing 5).

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 9
   * - Cells, synthesized netlist
     - 341,087, 7.69 mm² with the macros
   * - Cells after ``4_cts``
     - 258,696 and 24 macros, 7.34 mm², die 3,957 x 3,957 µm
   * - Flops per unit
     - vcbuf 10,380, lane 13,280 (four lanes), rxchk 7,348, retry 5,355, txfrm 4,027, bond 1,659, mgmt 1,629, qos 1,405, top 9, all 45,092
   * - Cells per unit, hierarchical synthesis
     - vcbuf 41,588, lane 35,342, rxchk 21,478, txfrm 18,013, retry 15,479, bond 10,894, qos 9,699, mgmt 8,217
   * - Setup, slow corner, ``clk``
     - WNS -1.191 ns, TNS -28.99 ns, 83 failing endpoints, all in vcbuf
   * - Setup, slow corner, lane clocks
     - ``tx_lane_clk`` +4.876 ns, ``rx_lane_clk0`` to ``3`` +4.189 to +5.299 ns
   * - Hold, fast corner, ``clk``
     - WNS -0.919 ns, TNS -32.27 ns, 50 failing endpoints (49 in mgmt, 1 in the top level)
   * - Hold, fast corner, lane clocks
     - +0.200 to +0.204 ns
   * - Worst setup path from a flop or macro, per unit
     - vcbuf +0.017, txfrm +0.056, bond +0.190, rxchk +0.379, retry +2.201, lane 0 +2.285, qos +2.826, mgmt +3.141 ns
   * - Largest fanout before repair
     - ``cg_test_en`` 502 (constant in operation), txfrm ``back_valid`` 219, the ``ln_rx_pop`` bits of bond 164 to 217 per bit, a lane's ``rst_n`` copy 190

Every path that starts at a flop or a macro meets setup. The 83 failing endpoints are the staging entries, ``held_reg`` and the staging clock-gate enables of ``ysl_vcbuf_txin``, and every one of them is reached from an AXI4-Stream input port (``s_axis_tkeep``, ``s_axis_tvalid``, ``s_axis_tlast``) through the beat decode and the slot selection. The clock tree puts about 3.6 ns of insertion delay on the core-clock flops, while an input port launches at its 0.2 ns minimum outside delay. The hold repair therefore put about 3.5 ns of delay cells on every input path, and the paths that also carry about ten gates of logic then miss setup. In the flow's own log ``repair_timing`` reached +0.004 ns for setup before the hold repair, which then made these paths fail again.

The 49 failing hold endpoints of mgmt are the APB capture flops (``addr_reg``, ``wdata``, ``strobe_reg``, ``write_reg``), each a direct path from its port. The hold repair of ``4_cts`` stopped with "Unable to repair all hold checks within margin" after it had inserted its buffers, worst -0.919 ns. These paths carry no logic, so more delay cells would fix them without a setup cost, and the flow's limit rather than the RTL ends the repair here. The one top-level endpoint (-0.505 ns) is a reset entry flop fed from its port.

The ingress of ``ysl_vcbuf_txin`` is the one part of the RTL that these figures point to: an input port should go straight into a flop, with the decode behind it, as every unit output already comes from a flop. vcbuf now registers every channel input before the decode (design review LW-20), so only port-to-flop paths are left at its ports. Run 10 is the first layout with that change.

Run 10
------

Run 10 is ``make synth`` on ``20b59c7``, the first layout with the vcbuf ingress register, made with the constraints and timing script of that commit (asynchronous clock groups, recovered clocks at 12.8 ns, setup at the slow corner and hold at the fast corner only). It took 93 minutes on three threads (synthesis 12, floorplan and macro placement 18, the two global placements 3 and 16, ``repair_design`` 8, detailed placement 8, ``4_cts`` 24, timing 3).

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 10
   * - Cells, synthesized netlist
     - 340,178, 7.73 mm² with the macros
   * - Cells after ``4_cts``
     - 257,073 and 24 macros, 7.34 mm², die 3,966 x 3,966 µm
   * - Flops per unit
     - vcbuf 10,988, lane 13,280 (four lanes), rxchk 7,357, retry 5,355, txfrm 4,027, bond 1,660, mgmt 1,629, qos 1,405, top 9, all 45,710
   * - Setup, slow corner, ``clk``
     - WNS -0.276 ns, TNS -2.03 ns, 29 failing endpoints, all in vcbuf
   * - Setup, slow corner, lane clocks
     - ``tx_lane_clk`` +5.023 ns, ``rx_lane_clk0`` to ``3`` +3.656 to +5.207 ns
   * - Hold, fast corner, ``clk``
     - WNS -0.657 ns, TNS -135.1 ns, 506 failing endpoints
   * - Hold, fast corner, lane clocks
     - +0.196 to +0.206 ns

The ingress register moved the failing setup paths away from the ``s_axis`` inputs. The 29 endpoints left are in the receive side of vcbuf: the output ring entries fed from the RX buffer macros, whose 7.35 ns clock to output leaves too little for the wire to the ring (worst from a macro -0.174 ns), the clock-gate enable of a channel's output stage, reached from ``m_axis_tready`` (-0.276 ns), and one row gate of the broadcast TX FIFO (-0.016 ns).

The failing hold endpoints are all direct paths from an input port into its first flop: 456 ingress registers of vcbuf, the 49 APB capture flops of mgmt and the ``rst_n`` entry flop. The hold repair of ``4_cts`` found 7,801 endpoints below its 0.2 ns margin, worst -3.689 ns, and stopped with "Unable to repair all hold checks within margin" after reporting 10 hold buffers inserted. In its setup pass, before the hold repair, ``repair_timing`` had left 25 endpoints at worst -0.176 ns.

We timed the same ``4_cts.odb`` again with the constraints and timing script of run 11, without a new layout. Every clock crossing meets its bound, by at least 8.671 ns at the slow corner and 9.666 ns at the fast corner. Setup at the fast corner meets (+3.172 ns on ``clk``). Hold at the slow corner fails at six of the same port paths (worst -0.073 ns, five vcbuf ingress registers and one APB capture flop).

Run 11
------

Run 11 is ``make synth`` on ``c7d8016``, with the constraints and timing script described above: every clock crossing bounded, the recovered clocks 100 ppm fast, and setup and hold checked at both corners. Its RTL holds the first lane set that follows lane health, the per-channel discard after a link reset, the bounded marker wait, the committed standby, the code-error count per PHY cycle and the two-word far-end reset rule. It took 86 minutes on four threads (synthesis 14, floorplan and macro placement 15, the two global placements 4 and 18, ``repair_design`` 7, detailed placement 9, ``4_cts`` 15, timing 3).

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 11
   * - Cells, synthesized netlist
     - 345,354, 7.76 mm² with the macros
   * - Cells after ``4_cts``
     - 262,658 and 24 macros, 7.42 mm², die 3,975 x 3,975 µm
   * - Flops per unit
     - vcbuf 11,146, lane 13,300 (four lanes), rxchk 7,357, retry 5,355, txfrm 4,027, bond 1,682, mgmt 1,629, qos 1,405, top 9, all 45,910
   * - Cells per unit, hierarchical synthesis
     - vcbuf 43,917, lane 35,451, rxchk 21,683, txfrm 18,012, retry 15,435, bond 11,189, qos 9,778, mgmt 8,217
   * - Setup, slow corner, ``clk``
     - WNS -0.002 ns, TNS -0.002 ns, 1 failing endpoint (mgmt)
   * - Setup, slow corner, lane clocks
     - ``tx_lane_clk`` +3.881 ns, ``rx_lane_clk0`` to ``3`` +5.201 to +6.815 ns
   * - Setup, fast corner
     - ``clk`` +3.209 ns, lane clocks +7.055 ns or more
   * - Hold, slow corner
     - ``clk`` +0.205 ns, lane clocks +0.443 ns or more
   * - Hold, fast corner
     - ``clk`` +0.197 ns, lane clocks +0.194 to +0.202 ns
   * - Clock crossings, worst slack against their bounds
     - +7.959 ns at the slow corner, +9.297 ns at the fast corner, none unbounded
   * - Worst setup path from a flop or macro, per unit, slow corner
     - vcbuf 0.000, bond +0.077, txfrm +0.178, rxchk +1.671, retry +2.338, qos +2.447, mgmt +2.728, lane 0 +8.543 ns
   * - Largest fanout before repair
     - ``cg_test_en`` 518 (constant in operation), bond ``fill_reg`` 262, txfrm ``back_valid`` 219, the clock-compensation FIFO ``control_shift`` bits 188 to 212, a lane's ``rst_n`` copy 210

In ``4_cts`` the setup pass of ``repair_timing`` reached 0.000 ns with no failing endpoint, and the hold repair then found 7,614 endpoints below its 0.2 ns margin and repaired all of them with 12,497 hold buffers. In run 10, with the clocks in asynchronous groups, the same hold repair gave up after 10 buffers. Every failing hold path of runs 9 and 10, the ingress registers of vcbuf, the APB capture flops and the ``rst_n`` entry flop, now meets.

The one failing endpoint is the enable of the clock gate in front of the APB capture flops of mgmt, reached from ``s_apb_psel`` through an inverter and an ``o21ai`` gate. The clock tree puts about 3.5 ns of insertion delay on the gate, while the port launches at its 0.2 ns minimum outside delay, so the hold repair put about 9.8 ns of delay cells (at the slow corner) on the path, and it arrives 2 ps late. The same holds in principle for every input port that passes logic before its first flop. Registering ``s_apb_psel`` before it meets any logic, as vcbuf now does for its channel inputs, would leave only a direct port-to-flop path.

Run 12
------

Run 12 is ``make synth`` on ``6b92a38``, with the constraints and timing script of run 11. Its RTL adds to run 11 the wake target that follows the sleeping lanes, the alignment of two transmit sets out of line, the 512-cycle standby vote wait, the STANDBY flush and the committed-lane loss rule, the bond TX view without committed lanes and the count of damaged frames. It took 158 minutes on six threads, on a machine that ran the CI suite meanwhile (synthesis 21, floorplan and macro placement 44, the two global placements 8 and 31, ``repair_design`` 11, detailed placement 13, ``4_cts`` 22, timing 8). ``make synth`` failed, on hold.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 12
   * - Cells, synthesized netlist
     - 347,164, 7.80 mm² with the macros
   * - Cells after ``4_cts``
     - 260,816 and 24 macros, 7.39 mm², die 3,984 x 3,984 µm
   * - Flops per unit
     - vcbuf 11,146, lane 13,328 (four lanes), rxchk 7,359, retry 5,355, txfrm 4,027, bond 1,721, mgmt 1,629, qos 1,405, top 9, all 45,979
   * - Cells per unit, hierarchical synthesis
     - vcbuf 43,917, lane 35,611, rxchk 21,628, txfrm 18,012, retry 15,432, bond 11,536, qos 9,715, mgmt 8,217
   * - Setup, slow corner, ``clk``
     - WNS +0.004 ns, no failing endpoint
   * - Setup, slow corner, lane clocks
     - ``tx_lane_clk`` +4.590 ns, ``rx_lane_clk0`` to ``3`` +5.445 to +6.652 ns
   * - Setup, fast corner
     - ``clk`` +3.246 ns, lane clocks +7.240 ns or more
   * - Hold, slow corner
     - ``clk`` WNS -0.273 ns, TNS -2.099 ns, 10 failing endpoints (mgmt); lane clocks +0.399 ns or more
   * - Hold, fast corner
     - ``clk`` WNS -0.947 ns, TNS -235.070 ns, 630 failing endpoints (vcbuf 600, mgmt 29, the ``rst_n`` entry flop); lane clocks +0.193 to +0.205 ns
   * - Clock crossings, worst slack against their bounds
     - +7.736 ns at the slow corner, +9.160 ns at the fast corner, none unbounded
   * - Worst setup path from a flop or macro, per unit, slow corner
     - vcbuf +0.004, bond +0.081, rxchk +0.679, txfrm +0.768, retry +1.306, mgmt +2.626, qos +2.808, lane 0 +7.736 ns
   * - Largest fanout before repair
     - ``cg_test_en`` 489 (constant in operation), txfrm ``back_valid`` 217, the clock-compensation FIFO ``control_shift`` bits 149 to 210, a lane's ``rst_n`` copy 195

Every failing hold endpoint is an input-port path into its first flop: the APB capture flops of mgmt, the channel ingress registers of vcbuf and the ``rst_n`` entry flop. The ports launch at their 0.2 ns minimum outside delay, while the clock tree gives the capture flops about 2.7 ns of insertion delay at the fast corner. In ``4_cts`` the setup pass reached +0.004 ns, and the hold repair then found 9,949 endpoints below its 0.2 ns margin, inserted 10,540 hold buffers and stopped with RSZ-0064 ("Unable to repair all hold checks within margin"). Its worst endpoint, ``u_mgmt.addr_reg[11]``, stayed at -0.966 ns through its last iterations. Each failing path holds six delay cells (about 1.5 ns at the fast corner), where about 2.7 ns are needed. In run 11 the same repair filled these paths and met hold, and one of them then missed setup at the slow corner by 2 ps. None of these paths changed between the two runs, so we read the difference as the repair's trade between hold at the fast corner and setup at the slow corner on port paths with a long clock insertion, not as an effect of the new RTL. A capture clock with less insertion delay at the input flops, or outside delays that carry the clock latency, would give these paths room at both corners.

Run 13
------

Run 13 is ``make synth`` on ``837a9ec``, the RTL of run 12 with the core-clock port delays counted from the ``rst_n`` entry flop and widened by the 0.5 ns chip skew (see `Constraints`_). It took 41 minutes on six threads, beside two one-thread runs of a unit alone (synthesis 7, floorplan and macro placement 6, the two global placements 2 and 8, ``repair_design`` 4, detailed placement 6, ``4_cts`` 6, timing 2). Its one setup violator at the slow corner shows as 0.000 ns in the group report, which the summary of that commit read as met, so that ``make synth`` passed. The summary now fails on any listed violator, and read by it run 13 fails on setup at the slow corner. The slack to six digits (-0.000113 ns), the clock latencies, the slews and the slew and capacitance violators below come from OpenROAD reads of its ``4_cts.odb`` with the same libraries, SDC and parasitics as ``syn/sta.tcl`` (``report_checks -digits 6``, ``report_clock_latency``, ``report_check_types``, ``report_disabled_edges``), made outside ``make synth``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 13
   * - Cells, synthesized netlist
     - 347,164, 7.80 mm² with the macros
   * - Cells after ``4_cts``
     - 258,033 and 24 macros, 7.35 mm², die 3,984 x 3,984 µm
   * - Flops per unit
     - vcbuf 11,146, lane 13,328 (four lanes), rxchk 7,359, retry 5,355, txfrm 4,027, bond 1,721, mgmt 1,629, qos 1,405, top 9, all 45,979
   * - Cells per unit, hierarchical synthesis
     - vcbuf 43,917, lane 35,611, rxchk 21,628, txfrm 18,012, retry 15,432, bond 11,536, qos 9,715, mgmt 8,217
   * - ``clk`` at the reference flop, and over every ``clk`` flop (rising edge)
     - 4.092 ns, 3.860 to 4.427 ns at the slow corner; 2.444 ns, 2.338 to 2.798 ns at the fast corner
   * - Setup, slow corner, ``clk``
     - WNS -0.000113 ns, 1 failing endpoint (bond)
   * - Setup, slow corner, lane clocks
     - ``tx_lane_clk`` +4.675 ns, ``rx_lane_clk0`` to ``3`` +5.548 to +6.854 ns
   * - Setup, fast corner
     - ``clk`` +4.422 ns, lane clocks +7.254 ns or more
   * - Hold, slow corner
     - ``clk`` +0.202 ns, lane clocks +0.416 ns or more
   * - Hold, fast corner
     - ``clk`` +0.169 ns, lane clocks +0.197 to +0.203 ns
   * - Clock crossings, worst slack against their bounds
     - +7.819 ns at the slow corner, +9.196 ns at the fast corner, none unbounded
   * - Worst setup path from a flop or macro, per unit, slow corner
     - bond -0.000, vcbuf +0.011, rxchk +0.557, txfrm +0.893, retry +1.747, qos +2.677, mgmt +2.738, lane 0 +7.819 ns
   * - Largest fanout before repair
     - ``cg_test_en`` 489 (constant in operation), txfrm ``back_valid`` 217, the clock-compensation FIFO ``control_shift`` bits 149 to 210, a lane's ``rst_n`` copy 195

In ``4_cts`` the setup pass of ``repair_timing`` took 262 failing endpoints to +0.007 ns. The hold repair then found 9,344 endpoints below its 0.2 ns margin, worst -1.594 ns on the recovered-clock inputs of lane 0, whose delays count from the clock at the port as before, and it reached the margin with 7,809 hold buffers. Every input-port path of run 12 now meets hold at both corners. Every ``clk`` flop takes its clock between 0.23 ns before and 0.35 ns after the reference flop, inside the 0.5 ns allowed to the chip, so an input path needs about 0.7 ns of delay at the fast corner rather than the 2.7 ns of run 12.

The one failing endpoint is the enable of the clock gate ``u_bond.u_tx.g_out[1].u_out_gate``, 16 cells from ``u_bond.lane_active_reg[0]``. The enable meets the inverted ``cg_test_en`` in a NAND2 just before the gate. ``cg_test_en`` (489 loads) and its inverted copy (396 loads on one ``sg13g2_inv_8``) are constant in operation, and the flow buffers neither, so their slew is about 43 ns. The timer lists the NAND's arc from that input as disabled by the constant, yet carries its slew onto the enable (11.3 ns, against 0.22 ns on the live input), and the gate's setup time grows to 1.70 ns. A later OpenSTA change leaves such arcs out of the slew (pull request "dcalc: no slew merge for constant disabled arcs"). The setup pass had met the endpoint, and the hold buffers and detailed placement after it took the last 7 ps. The same slew reaches the enables of other clock gates (404 of the 997 ``sg13g2_lgcp_1`` enable pins are over the slew limit), so their setup checks are pessimistic too. A buffer tree on ``cg_test_en``, or a timer with that fix, was not tried. ``make synth`` has no check of maximum slew or capacitance. ``report_check_types -max_slew -max_capacitance`` on this layout lists 1,932 pins over the 2.51 ns slew limit: 886 on the two constant nets, 1,042 on nets driven by gates with a constant input and 4 on the enables of two lane TX clock gates, two gates behind ``cg_test_en``. It also lists two SRAM macro inputs over their 0.60 ns slew limit by 0.01 ns and three SRAM macro outputs over their capacitance limit by less than 0.01 pF.

Run 14
------

Run 14 is ``make synth`` on a clean export of a tree with the RTL and SDC of run 13 (``837a9ec``) and the layout scripts as they then stood, with the scan enable buffered by ``syn/resize.tcl`` and the buffer share of ``syn/repair.tcl``. It took 80 minutes on four threads, beside the unit layouts of ``make pnr`` (synthesis 11, floorplan and macro placement 17, the two global placements 3 and 16, ``repair_design`` 7, detailed placement 9, ``4_cts`` 10, timing 5). The summary of that commit failed it on the slew and capacitance violators listed below. Read again by the present ``syn/summary.py``, which fails only a routed layout on them, its reports pass. After run 14, ``syn/config.mk`` changed only for units laid out alone and in the global-routing settings, which ``ysl_top`` does not reach in ``make synth``, and ``syn/synth.sh`` only in how it calls the flow's Makefile, so ``ysl_top`` was not laid out again.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 14
   * - Cells, synthesized netlist
     - 347,164, 7.80 mm² with the macros
   * - Cells after ``4_cts``
     - 257,889 and 24 macros, 7.35 mm², die 3,984 x 3,984 µm
   * - Buffers of ``repair_design`` after global placement
     - 1,378 on 774 nets (286 slew, 86 fanout and 404 capacitance violations found), the two ``cg_test_en`` nets among them
   * - ``repair_timing`` in ``4_cts``
     - setup: 281 failing endpoints taken to +0.001 ns; hold: 8,755 endpoints below the margin, 7,455 hold buffers, all repaired
   * - Setup, slow corner
     - ``clk`` +0.001 ns, ``tx_lane_clk`` +5.587 ns, ``rx_lane_clk0`` to ``3`` +6.286 to +7.528 ns
   * - Setup, fast corner
     - ``clk`` +4.380 ns, lane clocks +7.266 ns or more
   * - Hold, slow corner
     - ``clk`` +0.201 ns, lane clocks +0.417 ns or more
   * - Hold, fast corner
     - ``clk`` +0.169 ns, lane clocks +0.200 ns or more
   * - Clock crossings, worst slack against their bounds
     - +7.821 ns at the slow corner, +9.196 ns at the fast corner, none unbounded
   * - Worst setup path per unit, slow corner
     - vcbuf +0.001, bond +0.128, txfrm +0.868, rxchk +0.938, retry +1.657, qos +2.731, mgmt +2.740, lane 0 +7.821 ns, output ports +3.759 ns
   * - Pins over their maximum slew or capacitance
     - 5 and 5 (below)

The worst setup path runs from a vcbuf RX buffer macro (``B_DOUT``, 7.57 ns clock to output at the slow corner) through four buffers and a mux to an output ring entry, as in runs 10 to 13. No pin of the two ``cg_test_en`` nets or behind them is over its slew limit. The slew violators are the enables of two clock gates, ``u_rxchk.u_judge.u_bc_gate`` (3.19 ns) and ``u_retry.u_replay.u_made_gate`` (2.67 ns), with the gates that drive them, against the 2.51 ns limit, and one vcbuf SRAM address pin at 0.597 ns against 0.595 ns. The capacitance violators are five vcbuf SRAM outputs, by 0.004 pF or less against 0.064 pF. After ``4_cts`` the flow runs no ``repair_design`` until global routing, which is why only ``make pnr`` fails on them.

Reading runs 6 and 7
--------------------

Placement and buffering took the worst slack from the -38.6 ns of run 5 to about -17 ns, but the core clock still fails in every unit. Note that the flow of these runs stopped before the stages that repair timing. ``repair_timing`` runs in the stock flow after the clock tree and after global routing, and placement here is not timing driven, so these slacks are before any setup repair. They show where the RTL must change, and they are not a bound on what layout can reach.

The worst paths of the lanes, bond and qos (and in run 6 also of txfrm, rxchk and mgmt) start at ``rst_n``. The port has 3.1 ns of outside input delay, and ``repair_design`` builds its tree of about 3,000 loads from ``sg13g2_buf_1`` cells across a 3.9 mm die, so the reset reaches the units between 7 and 11 ns. In run 6 it met ``link_reset`` from mgmt in a NAND or NOR that fanned out to hundreds of synchronous-reset flops. Run 7 registers ``link_reset`` in the units (bond's copy has 317 loads, the vcbuf channel copies up to 103), but ``rst_n`` itself still drives 1,185 loads and 1,848 through one inverter. The same holds for ``tx_lane_rst_n`` in the lane TX domain, and in run 7 ``rx_lane_rst_n[2]`` meets its clock-gate enable in the clock-compensation FIFO of lane 2 with only 0.03 ns to spare. The mgmt path of run 7 starts at ``s_apb_paddr[9]``, whose 3.1 ns outside delay leaves too little for the address decode into the priority registers.

The reports ``setup_slow_<unit>_from_flops.txt`` give the worst path of each unit that starts at a flop. In run 7 these still fail by up to 13.7 ns.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path from a flop in run 7, start to end
     - Named nets on the way
     - Slack, ns, runs 6 and 7
   * - vcbuf
     - ``u_qos.grant_chan[2]`` to a TX buffer macro (``u_tx.g_bank[1]``)
     - ``frm_start_chan``, ``frm_start``, the TX buffer read address, then buffers on a long wire to the macro
     - -13.97, -13.73
   * - txfrm
     - ``u_mgmt.cfg_lane_en[2]`` to ``u_txfrm.u_pack.beat_item_seq_reg[12]``
     - ``g_lane[2].u_lane.enable``
     - -10.76, -10.88
   * - lanes
     - ``u_mgmt.cfg_lane_en[2]`` to ``g_lane[3].u_lane.u_txfifo.wr_level[3]``
     - ``g_lane[2].u_lane.enable``
     - -9.28, -10.25
   * - rxchk
     - ``u_rxchk.u_hold.hold_rd_ptr[0]`` to ``u_rxchk.u_unfrm.un_err[0]``
     - ``hold_rd_ptr``
     - -6.30, -7.52
   * - bond
     - ``u_mgmt.cfg_lane_en[2]`` to ``u_bond.u_tx.written_reg[6]``
     - ``g_lane[2].u_lane.enable``
     - -6.95, -7.12
   * - retry
     - ``u_mgmt.cfg_lane_en[2]`` to a retry store macro (``u_retry.g_bank[1]``)
     - ``g_lane[2].u_lane.enable``
     - -10.68, -6.94
   * - qos
     - ``u_qos.grant_chan[2]`` to ``u_qos.take_chan_reg[2]``
     - ``frm_start_chan``, ``frm_start``
     - -5.40, -1.70
   * - mgmt
     - ``u_mgmt.wait_done_reg`` to ``u_mgmt.prio_reg[0][0]``
     - 
     - -3.08, +1.53

In run 6 the flop paths of retry and txfrm started at bond's ``tx_set`` through ``rp_start``, and those of vcbuf, qos and mgmt at ``link_reset``. In run 7 the lane enable from ``cfg_lane_en`` leads txfrm, retry, bond and the lanes, and the frame start from qos leads vcbuf.

The twenty largest nets before repair, from ``fanout.txt``, leave out clock nets and tie cells. Loads are counted through the ABC buffers, and none of these nets had any. A dash means the net is not among the twenty of that run.

.. list-table::
   :header-rows: 1

   * - Net
     - Driver
     - Unit
     - Loads, runs 6 and 7
   * - ``rst_n`` inverted
     - inverter on ``rst_n``
     - top
     - 1,693, 1,848
   * - ``rst_n``
     - port
     - top
     - 1,136, 1,185
   * - ``rst_n`` and ``link_reset``
     - NAND of ``rst_n`` and inverted ``link_reset``
     - top, mgmt
     - 817, -
   * - ``u_txfrm.u_queue.head_index_reg[0][0]``
     - flop
     - txfrm
     - 486, 400
   * - ``link_reset`` inverted
     - inverter on ``u_mgmt.u_link.link_reset``
     - mgmt
     - 437, -
   * - ``cg_test_en`` inverted
     - inverter on ``cg_test_en`` (constant in operation)
     - top
     - 403, 408
   * - ``u_bond.u_rx.rx_set[3]``, ``[2]``, ``[1]``
     - flops
     - bond
     - 403, 373, 311, -
   * - ``cg_test_en``
     - port (constant in operation)
     - top
     - 386, 385
   * - ``tx_lane_rst_n``
     - port
     - top (lane TX)
     - 384, 374
   * - ``u_retry.free_index_reg[0]``, ``[1]``
     - flops
     - retry
     - 368, 368 each
   * - ``rst_n`` or ``link_reset``
     - NOR of ``link_reset`` and inverted ``rst_n``
     - top, mgmt
     - 340, -
   * - ``u_txfrm.u_queue.head_index_reg[0][10]``
     - flop
     - txfrm
     - 322, 305
   * - ``u_txfrm.u_queue.head_index_reg[0][5]``
     - flop
     - txfrm
     - 320, 314
   * - ``u_mgmt.u_link.link_reset``
     - flop
     - mgmt
     - 318, -
   * - ``u_bond.u_rx.link_reset_reg``
     - flop
     - bond
     - -, 317
   * - ``u_rxchk.u_hold.bank_rd_addr[0..3][0..1]``
     - flops
     - rxchk
     - 289 each (3 of them in run 6, all 8 in run 7)
   * - ``u_retry.bc_index[0]``
     - flop
     - retry
     - -, 284

Each report lists about 250 core-clock nets over 64 loads (247 in run 6, 248 in run 7).

Every run maps the same 24 macros.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Store
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``, ``RM_IHPSG13_2P_1024x16_c2_bm_bist``
     - 4 each
     - vcbuf RX buffer, 4 banks of 1,024 x 36
   * - ``RM_IHPSG13_2P_256x32_c2_bm_bist``, ``RM_IHPSG13_2P_256x8_c2_bm_bist``
     - 4 each
     - vcbuf TX buffer, 4 banks of 256 x 36
   * - ``RM_IHPSG13_1P_256x32_c2_bm_bist``, ``RM_IHPSG13_1P_256x8_c3_bm_bist``
     - 4 each
     - retry data store, 4 banks of 256 x 36

Hold
----

Runs 6 and 7 timed hold with ideal clocks and no hold repair. In run 7, 185 failing core-clock endpoints are data inputs of the vcbuf buffer macros (97 RX, 88 TX) and 9 are data inputs of a retry store macro. The macros' hold time at the fast corner is longer than the clock to Q of the flops that drive them (worst -0.24 ns). The other 341 are output ports, mostly ``m_axis`` data, whose flops reach the port sooner than the 0.2 ns outside hold time allows (worst -0.04 ns), and 124 lane TX ports (``phy_tx_data``, ``phy_tx_k``) fail the same way (-0.04 ns). Run 6 had 225 (198 RX, 27 TX), 18, 513 and 17 such endpoints. Hold repair after the clock tree adds delay on such paths, and the present flow runs it in ``4_cts``. Hold was reported but not counted as a failure in those runs.

Tie cells and ABC buffers
-------------------------

Run 7 added 42,902 tie cells in the floorplan and removed 183,808 buffers, 165,675 of them ``sg13g2_buf_1`` from ABC. To find their causes we ran the flow's synthesis step alone on ``ysl_top`` at ``d9aea31`` (one thread, 20 minutes) and traced every load of the two constant nets and every buffer of ``1_2_yosys.v`` with a throwaway script that is not part of the repository. The netlist holds 344,876 cells, among them 169,066 ``sg13g2_buf_1``, 14,969 ``sg13g2_buf_2`` and 39,886 flops. Yosys ties constants to one ``sg13g2_tiehi`` and one ``sg13g2_tielo`` (``hilomap -singleton``), and the floorplan gives every load of these its own tie cell, so the tie cells of a run are the loads of the two constant nets. This netlist has 40,203 of them. The difference from the 42,902 of run 7, which was made at ``383a5ca``, has not been traced.

.. list-table::
   :header-rows: 1

   * - Tie loads
     - Pins
     - Cause
   * - 39,886
     - ``RESET_B`` of every flop (``sg13g2_dfrbpq_1``), high
     - The library has no flop without an asynchronous reset, and our resets are synchronous, so every flop has its reset pin tied off. Not an RTL matter.
   * - 200
     - the BIST enable, clock, select and read and write enables of every SRAM macro port, low
     - Required by the macros (RAM wrappers)
   * - 40
     - ``A_DLY`` and ``B_DLY``, high
     - Required by the macros (RAM wrappers)
   * - 32
     - ``A_REN`` of the 16 two-port macros, ``B_WEN`` and ``B_REN`` of eight of them
     - Port directions fixed by the RAM wrappers
   * - 32
     - the output ports ``m_axis_tkeep[8c]`` (high) and the 24 bits of ``phy_tx_k`` that belong to bytes 1 to 3 (low), each through a buffer
     - Constant ports, which the boundary rule allows
   * - 13
     - ``D`` of ``u_txfrm.u_finish.st_wr_entry[33:35]``, ``[69:71]``, ``[105:107]``, ``[141:143]`` and ``u_rxchk.u_unfrm.un_seg2_mask[0]``, low
     - Flops whose input is constant. The first twelve are the upper three K-flag bits of the four store entries, which are always zero. Synthesis keeps them because they have no reset and their first value is unknown. They should be constants in the RTL.

So the tie cells follow the flop count, and only the 13 constant flops have a cause in the RTL.

Of the 169,066 ``sg13g2_buf_1``, 91,249 are the only buffer on their net, and 84,003 of these sit between a gate whose only load is the buffer and a single load. They come from ABC's delay-driven mapping (the flow maps with ``abc_speed.script`` and a 10,417 ps target, which ends in ``buffer``, ``upsize`` and ``dnsize``), carry no logic and have no cause in the RTL. The floorplan removes them (``REMOVE_ABC_BUFFERS``). Another 27,423 sit in 7,541 trees of 2 to 15 buffers. The remaining 50,394 sit in 1,171 trees of 16 or more, which ABC builds on nets with hundreds of loads. These are selects and write enables that drive far more than the 64 mux inputs the timing rules allow, and they have causes in the RTL. The table lists their sources, found by tracing the root of each tree back through at most eight gates to a flop or a port (2,584 buffers have none within eight gates).

.. list-table::
   :header-rows: 1

   * - Unit
     - Source
     - Loads
     - Buffers in trees of 16 or more
   * - txfrm
     - ``u_txfrm.u_queue.wr_ptr_reg``
     - write selects of the queue entries ``u_txfrm.u_queue.g_entry[].value_reg``
     - 12,608
   * - rxchk
     - ``u_rxchk.u_unfrm.un_wr_entries``, ``u_rxchk.u_unfrm.un_wr_base``
     - write selects of the hold buffer rows (``u_rxchk.u_hold``, ``g_bank[].u_bank.g_flop.g_row[].data_reg``)
     - 7,789
   * - retry
     - ``u_retry.u_replay.g_fifo[].group_reg``
     - replay FIFO read
     - 3,529
   * - vcbuf
     - ``u_vcbuf.u_tx.g_in[].u_in.in_ptr_reg``, ``wr_ptr`` and ``eligible``
     - write selects of the staging entries ``g_in[].u_in.g_stage[].entry_reg`` and ``u_vcbuf.u_tx.ws_data_reg``
     - 4,027
   * - rxchk and vcbuf
     - ``u_rxchk.u_hold.rxw_chan``
     - ``u_vcbuf.u_rx.g_chan[].shadow_reg`` and ``written_num_reg`` (the receive write crosses the unit boundary into vcbuf's selects)
     - 1,890
   * - vcbuf
     - ``u_vcbuf.u_rx.land_slot_reg``, ``land_num_reg``
     - write selects of the output ring ``u_vcbuf.u_rx.g_chan[].u_out.g_ring[].entry_reg``
     - 2,027
   * - vcbuf
     - ``u_vcbuf.u_tx.r2_data_reg``
     - TX buffer read data into txfrm's queue
     - 1,420
   * - vcbuf
     - ``u_vcbuf.u_bc.u_tx_fifo.wr_ptr_reg``, ``u_vcbuf.u_bc.u_rx_fifo.wr_ptr_reg``
     - broadcast FIFO rows
     - 1,992
   * - mgmt
     - port ``s_apb_paddr``
     - register write decode (``sched_reg``) and read mux
     - 1,290
   * - bond and lanes
     - ``u_bond.u_rx.pop_valid_reg``, ``set_check_reg``, ``link_reset_reg``, ``fill_reg``
     - deskew slots ``u_bond.u_rx.slot_reg`` and, across the boundary, the lanes' ``u_ccfifo.entry_reg`` (the pop is combinational into the lane)
     - 2,108
   * - bond and lanes
     - ``u_bond.u_ctrl.tx_set``, ``u_bond.u_tx.limit_reg``
     - lane TX FIFO rows (``u_txfifo.g_bank[].u_fifo.g_row[].data_reg``)
     - 1,211
   * - lanes
     - port ``rx_lane_rst_n``
     - the received word registers ``u_rx.word_data_reg``, ``cur_data_reg`` and ``prev_data_reg``, which are data but are reset
     - 835
   * - txfrm
     - ``u_txfrm.u_pack.beat_end_reg``, ``u_txfrm.u_src.d2_type_reg``, ``u_txfrm.u_queue.count``
     - beat and queue selects
     - 1,022
   * - qos and mgmt
     - ``u_qos.slot_now``, ``u_mgmt.cfg_slot_len``
     - slot counter compare
     - 546

Since these runs the ``s_apb_paddr`` row is gone: mgmt registers the request in the setup cycle and decodes each register from the registered address with a match of its own. The other rows belong to the units, and the remedies are those of the timing rules: registered reads or replicated select copies for flop arrays written or read through a moving pointer, flops at the boundary for the receive write and the lane pop, and no reset on data registers.

For comparison with the flat count, the hierarchical synthesis of ``syn/hier_stat.tcl``, run by hand on the elaborated design of the same synthesis, gives the cells of each unit without ABC's buffers: vcbuf 39,028, qos 5,659, txfrm 27,483, retry 12,893, rxchk 27,088, bond 7,954, the four lanes 37,027 and mgmt 7,887, 165,019 in all (14.5 minutes on one thread).

Not run
-------

- Routing of the full-size ``ysl_top``. ``make pnr`` routes the units alone (see `Layout`_).
- The KLayout DRC and LVS decks of the PDK. ``make pnr`` checks only the detailed router's own DRC.
- The typical corner.
- FSM extraction (see above).
- Gate-level simulation with cell delays. Both gate-level checks run the cells with zero delay.
- A power grid check (``check_power_grid``) on the full design, for the reason given under Power grid.
