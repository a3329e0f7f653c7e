Synthesis and timing
====================

``make synth`` takes the full-size ``ysl_top`` through the stock OpenROAD-flow-scripts flow on the IHP SG13G2 platform, from synthesis through floorplan, global placement and ``repair_design`` (the stage ``3_4_place_resized``), and then times the placed netlist in OpenROAD at the slow and fast corners with wire parasitics estimated from the placement. It is not part of ``make test``. It needs ``FLOW_HOME`` (the ``flow`` folder of OpenROAD-flow-scripts) and ``PDK_ROOT`` (the folder that holds ``ihp-sg13g2``), and writes everything under ``build/syn/ysl_top``. ``SYN_CORES`` sets the threads given to the flow (4 by default).

Detailed placement, clock tree synthesis and routing are not run, so clocks are ideal and hold is not repaired. The target fails when setup slack is negative at the slow corner, when ``check_setup`` reports a problem, or when a report is missing or cannot be read.

Flow
----

``syn/synth.sh`` runs these steps, each a call of the flow's own Makefile with ``syn/config.mk``:

#. ``synth``: Yosys with the slang frontend.
#. The fanout report (``syn/fanout.tcl``) on ``1_synth.odb``, before any buffer is removed or inserted.
#. Floorplan, macro placement, tap cells, power grid, global placement without and with pins, and ``repair_design``, up to ``3_4_place_resized.odb``.
#. Static timing (``syn/sta.tcl``) on ``3_4_place_resized.odb`` with ``estimate_parasitics -placement``.
#. ``syn/summary.py``, which reads every report, prints the figures below and sets the exit status.

The environment variable ``YSL_SRC`` can point the flow at another source tree, such as a clean export of a commit, while the scripts and settings come from the work tree.

Settings
--------

``syn/config.mk`` sets the slang frontend, the defines ``YSL_SYNTH_MACROS`` and ``YSL_SYNTH_CELLS`` (RAM wrappers map to the PDK SRAM macros, clock gates to ``sg13g2_lgcp_1``), ``CORNERS = slow fast`` and ``HOLD_SLACK_MARGIN = 0.2``. Every macro size the RAM wrappers can pick is listed in ``ADDITIONAL_LEFS``, the three ``ADDITIONAL_*_LIBS`` and ``ADDITIONAL_GDS``, referenced where they lie in the PDK.

``SYNTH_ARGS`` is ``-noabc -nofsm``. FSM extraction is off because it had not finished on ``ysl_top`` after 15 minutes, so state registers keep their RTL encoding. Note that the flow still maps the netlist with ABC after ``synth``, so ``-noabc`` only keeps ABC out of the generic synthesis steps. Synthesis is flat. Flops keep their RTL names, but combinational cells get generated names, which is why the reports count flops per unit and not cells.

The platform marks ``sg13g2_lgcp_1`` as ``dont_use``. That only stops the tools from choosing it, and the instances placed by ``ysl_clock_gate`` are kept.

The layout settings were chosen so that a run ends in about an hour on six threads.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 50
     - The flow sizes the core from the synthesized area, which still holds ABC's ``sg13g2_buf_1`` chains (about a sixth of it). Once they are removed the design fills about 43% of the core.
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
     - Removes the ABC buffer chains at once. The flow's alternative, setup repair on the unplaced netlist, was not tried, because it would work on about 12,500 failing endpoints before any wire is known.
   * - ``GPL_TIMING_DRIVEN``, ``GPL_ROUTABILITY_DRIVEN``
     - 0, 0
     - Keeps global placement short. ``repair_design`` still buffers every net after placement.
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
     - The platform grid has no macro grid (see below).

Power grid
----------

``syn/pdn.tcl`` is the platform's grid (``TopMetal1`` and ``TopMetal2`` ring and stripes, ``Metal1`` rails) with a grid for the SRAM macros added. The macro supply pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` are vertical ``Metal4`` bars. They are joined to ``VDD`` and ``VSS`` by global connections, and horizontal ``Metal5`` stripes (2.2 um wide, 20 um pitch) cross them and meet the ``TopMetal1`` stripes of the core grid. The smallest macro is 74 um high and gets three stripes. On a trial with two macros, ``check_power_grid`` found every macro connected. It also flags the standard cells, which are not yet legalized onto their rows at this stage, so the check is not part of ``make synth``.

Constraints
-----------

``syn/constraints.sdc`` is the one SDC for synthesis and layout.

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
     - ``rx_lane_clk[0]`` to ``rx_lane_clk[3]``
     - 12.8 ns (78.125 MHz)

Every port has a maximum and a minimum delay relative to its own clock. The maximum is 30% of that clock's period for inputs and outputs. The minimum input delay is 0.2 ns (an outside flop's clock to Q), and the minimum output delay is -0.2 ns (an outside flop's hold time). Inputs are driven by ``sg13g2_buf_4`` and outputs carry 10 fF.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
   * - ``rst_n``, APB inputs, ``s_axis_*`` inputs, ``m_axis_tready``, ``s_bc_tdata``, ``s_bc_tvalid``, ``m_bc_tready``
     - ``clk``
   * - APB outputs, ``irq``, ``s_axis_tready``, ``m_axis_*`` outputs, ``s_bc_tready``, ``m_bc_*`` outputs, ``phy_powerdown``
     - ``clk``
   * - ``tx_lane_rst_n``, ``phy_tx_data``, ``phy_tx_k``
     - ``tx_lane_clk``
   * - ``rx_lane_rst_n[i]``, lane *i* bits of ``phy_rx_data``, ``phy_rx_k`` and ``phy_rx_err``
     - ``rx_lane_clk``\ *i*
   * - ``phy_ready``, ``phy_sigdet``
     - ``clk`` (see exceptions)

Timing exceptions
-----------------

- The six clocks are asynchronous groups (``set_clock_groups -asynchronous``). Every crossing between them goes through ``ysl_async_fifo`` or ``ysl_sync``, so no path between two clocks is timed.
- ``phy_ready`` and ``phy_sigdet`` come from the PHY with no relation to any clock here. The path from these ports to the first flop of their synchronizer (``u_phy_sync``, ``meta_reg``) is a false path. They still have a budget on ``clk``, so any other load of these ports would be timed.
- ``cg_test_en`` is a static case at 0. It only opens every clock gate for scan and is tied low in operation.

Nothing else is cut. The reset ports are timed like any other input, after ``repair_design`` has buffered them. Runs 1 to 5, which timed the unbuffered netlist, cut the paths from the reset ports in the timing script only.

Reports
-------

.. list-table::
   :header-rows: 1

   * - File under ``build/syn/ysl_top``
     - Contents
   * - ``fanout.txt``
     - The twenty largest nets before repair and every core-clock net over 64 loads, with driver and unit
   * - ``sta/setup_slow_groups.txt``, ``sta/hold_fast_groups.txt``
     - WNS per clock
   * - ``sta/setup_slow_violators_<clock>.txt``, ``sta/hold_fast_violators_<clock>.txt``
     - Every failing endpoint with its slack
   * - ``sta/setup_slow_<unit>.txt``
     - The three worst paths into each unit, and ``setup_slow_ports.txt`` into the output ports
   * - ``sta/setup_slow_<unit>_from_flops.txt``
     - The same, leaving out paths that start at an input port (for reading only)
   * - ``sta/paths.txt``
     - The worst path into each unit, one line per stage
   * - ``sta/units.txt``
     - Cells, macros, area, die size and flops per unit after ``repair_design``
   * - ``summary.txt``
     - What ``syn/summary.py`` prints

Results
-------

Every run was made on a clean export of the commit named, without the uncommitted changes of any work tree. Slack is at the slow corner (1.08 V, 125 C) for setup and at the fast corner (1.32 V, -40 C, SRAM macros at -55 C) for hold. Clocks are ideal in every run.

Run 6 is ``make synth`` on ``3dc62dc`` with six threads. It took 69 minutes: synthesis 16, floorplan 4, macro placement 13, the two global placements 6 and 14, ``repair_design`` 9 and timing 6. The fanout report and the timing reports were then made again on the same netlists with the scripts as committed here, which added the driver inputs, the reports from flops and the net names. The slack and endpoint figures did not change.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 6 (``3dc62dc``)
   * - Cells after synthesis (of which ``sg13g2_buf_1``)
     - 343,764 (166,871)
   * - Area after synthesis, macros included
     - 7.35 mm²
   * - Cells after ``repair_design``, macros included
     - 230,316
   * - Changes before and in ``repair_design``
     - 185,164 ABC buffers removed, 42,704 tie cells added, 26,988 buffers added in 5,205 nets, 257 cells resized
   * - Area after ``repair_design``, macros included
     - 6.52 mm² (2.48 mm² of it in the 24 macros)
   * - Die
     - 3.87 mm by 3.87 mm
   * - Flops
     - 39,155
   * - Setup WNS and TNS ``clk``
     - -17.36 ns, -53,768 ns
   * - Setup WNS and TNS ``tx_lane_clk``
     - -0.74 ns, -24.0 ns
   * - Setup WNS ``rx_lane_clk0`` to ``3``
     - 3.08, 3.44, 3.23 and 2.29 ns (no TNS)
   * - Hold WNS and TNS ``clk``
     - -0.22 ns, -37.0 ns
   * - Hold WNS and TNS ``tx_lane_clk``
     - -0.022 ns, -0.22 ns
   * - Hold WNS ``rx_lane_clk0`` to ``3``
     - 0.16 to 0.17 ns (no TNS)

Flops and failing endpoints per unit are given below. The lanes are counted together. The ports row holds the output ports, and top holds the three flops outside the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
     - Failing setup endpoints, ``clk``
     - Worst setup slack, ns
     - Failing hold endpoints, ``clk``
   * - vcbuf
     - 9,725
     - 3,223
     - -13.97
     - 225
   * - qos
     - 279
     - 281
     - -7.11
     - 0
   * - txfrm
     - 2,295
     - 1,801
     - -10.94
     - 0
   * - retry
     - 4,632
     - 522
     - -10.68
     - 18
   * - rxchk
     - 7,015
     - 748
     - -6.37
     - 0
   * - bond
     - 761
     - 491
     - -15.03
     - 0
   * - mgmt
     - 1,550
     - 1,522
     - -5.47
     - 0
   * - lanes
     - 12,895
     - 4,982 (and 80 on ``tx_lane_clk``)
     - -17.36 (-0.74)
     - 0 (17 on ``tx_lane_clk`` ports)
   * - top
     - 3
     - 3
     - -3.76
     - 0
   * - ports
     - 
     - 10
     - -4.04
     - 513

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

Reading run 6
-------------

Placement and buffering took the worst slack from the -38.6 ns of run 5 to -17.4 ns, but the core clock still fails in every unit. The worst path of every unit except retry and vcbuf starts at ``rst_n``. The port has 3.1 ns of outside input delay, and ``repair_design`` builds its tree of about 2,800 loads from ``sg13g2_buf_1`` cells across a 3.9 mm die, so the reset reaches the units between 7 and 11 ns. It then meets ``link_reset`` from mgmt in a NAND or NOR whose output fans out to hundreds of synchronous-reset flops, and the logic after it brings the lane paths to 27 ns. The same holds for ``tx_lane_rst_n`` in the lane TX domain (-0.74 ns, 80 endpoints). The retry path starts at ``u_bond.u_ctrl.tx_set`` and the vcbuf path at ``u_mgmt.u_link.link_reset``, both through the same kind of buffer tree. The reports ``setup_slow_<unit>_from_flops.txt`` give the worst path of each unit that starts at a flop, and these still fail by 3 to 14 ns.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path from a flop, start to end
     - Named nets on the way
     - Slack, ns
   * - vcbuf
     - ``u_mgmt.u_link.link_reset`` to a TX buffer macro (``u_tx.g_bank[1]``)
     - ``link_reset``, ``frm_start``, the TX buffer read address, then seven buffers on a long wire to the macro
     - -13.97
   * - txfrm
     - ``u_bond.u_ctrl.tx_set[0]`` to ``u_txfrm.idle_timer_reg[15]``
     - ``tx_mask[0]``, ``rp_start``
     - -10.76
   * - retry
     - ``u_bond.u_ctrl.tx_set[0]`` to ``u_retry.timer_reg[4]``
     - ``tx_mask[0]``, ``rp_start``
     - -10.68
   * - lanes
     - ``u_mgmt.cfg_lane_en[1]`` to ``g_lane[1].u_lane.u_ccfifo.g_bank[3].u_fifo.rd_gray_reg[2]``
     - ``g_lane[1].u_lane.enable``
     - -9.28
   * - bond
     - ``u_mgmt.cfg_lane_en[1]`` to ``u_bond.u_rx.pop_entry_reg[112]``
     - ``g_lane[1].u_lane.enable``
     - -6.95
   * - rxchk
     - ``u_rxchk.u_hold.hold_rd_ptr[2]`` to ``u_rxchk.u_unfrm.wr_ptr_reg[4]``
     - ``hold_rd_ptr``
     - -6.30
   * - qos
     - ``u_mgmt.u_link.link_reset`` to ``u_qos.take_chan_reg[0]``
     - ``link_reset``, ``frm_start``
     - -5.40
   * - mgmt
     - ``u_mgmt.u_link.link_reset`` to ``u_mgmt.u_link.up_count_reg[0]``
     - ``link_reset``
     - -3.08

Note that the flow stops before the stages that repair timing. ``repair_timing`` runs in the stock flow after the clock tree and after global routing, and placement here is not timing driven, so these slacks are before any setup repair. They show where the RTL must change, and they are not a bound on what layout can reach.

The RTL changes that follow from run 6 are a registered copy of the core reset in each unit (and of ``tx_lane_rst_n`` in each lane), so that no unit sees the reset port through a long tree, a local register of ``link_reset`` in each unit, and copies of the high-fanout selects in the table below.

The twenty largest nets before repair, from ``fanout.txt``, leaving out clock nets and tie cells. Loads are counted through the ABC buffers, and none of these nets had any.

.. list-table::
   :header-rows: 1

   * - Net
     - Driver
     - Unit
     - Loads
   * - ``rst_n`` inverted
     - inverter on ``rst_n``
     - top
     - 1,693
   * - ``rst_n``
     - port
     - top
     - 1,136
   * - ``rst_n`` and ``link_reset``
     - NAND of ``rst_n`` and inverted ``link_reset``
     - top, mgmt
     - 817
   * - ``u_txfrm.u_queue.head_index_reg[0][0]``
     - flop
     - txfrm
     - 486
   * - ``link_reset`` inverted
     - inverter on ``u_mgmt.u_link.link_reset``
     - mgmt
     - 437
   * - ``cg_test_en`` inverted
     - inverter on ``cg_test_en`` (constant in operation)
     - top
     - 403
   * - ``u_bond.u_rx.rx_set[3]``
     - flop
     - bond
     - 403
   * - ``cg_test_en``
     - port (constant in operation)
     - top
     - 386
   * - ``tx_lane_rst_n``
     - port
     - top (lane TX)
     - 384
   * - ``u_bond.u_rx.rx_set[2]``
     - flop
     - bond
     - 373
   * - ``u_retry.free_index_reg[0]``, ``[1]``
     - flops
     - retry
     - 368 each
   * - ``rst_n`` or ``link_reset``
     - NOR of ``link_reset`` and inverted ``rst_n``
     - top, mgmt
     - 340
   * - ``u_txfrm.u_queue.head_index_reg[0][10]``
     - flop
     - txfrm
     - 322
   * - ``u_txfrm.u_queue.head_index_reg[0][5]``
     - flop
     - txfrm
     - 320
   * - ``u_mgmt.u_link.link_reset``
     - flop
     - mgmt
     - 318
   * - ``u_bond.u_rx.rx_set[1]``
     - flop
     - bond
     - 311
   * - ``u_rxchk.u_hold.bank_rd_addr[0][0]``, ``[0][1]``, ``[1][0]``
     - flops
     - rxchk
     - 289 each

The report lists 247 core-clock nets over 64 loads in all.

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

Hold is timed with ideal clocks and no hold repair. On the core clock, 225 failing endpoints are data inputs of the RX buffer macros and 18 are data inputs of a retry store macro. The macros' hold time at the fast corner is longer than the clock to Q of the flops that drive them (worst -0.22 ns). The other 513 are output ports, mostly ``m_axis`` data, whose flops reach the port sooner than the 0.2 ns outside hold time allows (worst -0.04 ns), and the lane TX ports ``phy_tx_data`` and ``phy_tx_k`` fail the same way (-0.02 ns). Hold repair after the clock tree adds delay on such paths. Hold is reported but not counted as a failure of ``make synth``.

Not run
-------

- Detailed placement, clock tree, ``repair_timing``, routing and extraction. The repository has no ``make pnr`` target yet.
- The typical corner.
- Synthesis of single units. The SDC is written for the ports of ``ysl_top``, so a unit alone would need its own constraints.
- FSM extraction (see above).
- The gate-level netlist test.
- A power grid check (``check_power_grid``) on the full design, for the reason given under Power grid.
