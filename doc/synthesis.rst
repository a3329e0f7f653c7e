Synthesis and timing
====================

We synthesize the full-size ``ysl_top`` with the stock OpenROAD-flow-scripts IHP SG13G2 platform and time the netlist with OpenSTA. ``make synth`` runs both (``syn/synth.sh``) and is not part of ``make test``. It needs ``FLOW_HOME`` (the ``flow`` folder of OpenROAD-flow-scripts) and ``PDK_ROOT`` (the folder that holds ``ihp-sg13g2``), and writes everything under ``build/syn/ysl_top``.

The flow stops after synthesis. There is no placement, clock tree or routing here, which is the job of ``make pnr``. The target fails when setup slack is negative at the slow corner, when ``check_setup`` reports a problem, or when a report cannot be read.

Flow settings
-------------

``syn/config.mk`` sets the slang frontend, the defines ``YSL_SYNTH_MACROS`` and ``YSL_SYNTH_CELLS`` (RAM wrappers map to the PDK SRAM macros, clock gates to ``sg13g2_lgcp_1``), ``CORNERS = slow fast`` and ``HOLD_SLACK_MARGIN = 0.2``. Every macro size the RAM wrappers can pick is listed in ``ADDITIONAL_LEFS``, the three ``ADDITIONAL_*_LIBS`` and ``ADDITIONAL_GDS``, referenced where they lie in the PDK.

``SYNTH_ARGS`` is ``-noabc -nofsm``. FSM extraction is off because it had not finished on ``ysl_top`` after 15 minutes. State registers then keep their RTL encoding. Note that the flow still maps the netlist with ABC after ``synth``, so ``-noabc`` only keeps ABC out of the generic synthesis steps.

The platform marks ``sg13g2_lgcp_1`` as ``dont_use``. That only stops the tools from choosing it, and the instances placed by ``ysl_clock_gate`` are kept.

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
- Before placement only, ``syn/sta.tcl`` cuts the paths that start at ``rst_n``, ``tx_lane_rst_n`` and ``rx_lane_rst_n``. Each of these ports drives thousands of synchronous-reset flops through one unbuffered net, so its delay here says nothing about the design. The cut is not in the SDC, so a layout run (``make pnr``) times the resets once ``repair_design`` has buffered them. The resets are never declared as clocks. ``check_setup`` runs before the cut and reports no unconstrained endpoint.

Results
-------

Every run was made on a clean export of the commit named, without the uncommitted changes in the shared work tree. Run 1 called the flow and ``syn/sta.tcl`` directly with the settings above, before ``make synth`` was committed. Runs 2 to 4 are ``make synth``. Slack is at the slow corner (1.08 V, 125 C) for setup and the fast corner (1.32 V, -40 C, SRAM macros at -55 C) for hold, with ideal clocks and no wire load.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 1 (``9a3ea66``)
     - Run 2 (``b9a69e0``)
     - Run 3 (``7c923de``)
     - Run 4 (``8ec1cf0``)
   * - Cells
     - 286,316
     - 294,236
     - 325,201
     - 324,987
   * - of which ``sg13g2_buf_1`` from ABC
     - 155,582
     - 159,560
     - 158,533
     - 159,316
   * - Flops (``sg13g2_dfrbpq_1``)
     - 31,850
     - 34,045
     - 38,106
     - 38,140
   * - Clock gates (``sg13g2_lgcp_1``)
     - 637
     - 701
     - 798
     - 798
   * - Area, macros included
     - 6.44 mm²
     - 6.61 mm²
     - 7.14 mm²
     - 7.14 mm²
   * - Setup WNS ``clk``
     - -43.29 ns
     - -95.34 ns
     - -58.59 ns
     - -44.46 ns
   * - Setup WNS ``tx_lane_clk``
     - 5.49 ns
     - 4.41 ns
     - 4.12 ns
     - 4.35 ns
   * - Setup WNS, worst of ``rx_lane_clk0`` to ``3``
     - 6.78 ns
     - 6.14 ns
     - 6.24 ns
     - 6.60 ns
   * - Failing setup endpoints (``clk``)
     - 4,286
     - 4,847
     - 9,592
     - 9,770
   * - Hold WNS ``clk``
     - -0.27 ns
     - -0.27 ns
     - -0.27 ns
     - -0.27 ns
   * - Hold WNS ``tx_lane_clk``
     - -0.09 ns
     - -0.09 ns
     - -0.09 ns
     - -0.09 ns
   * - Hold WNS, worst of ``rx_lane_clk0`` to ``3``
     - 0.20 ns
     - 0.19 ns
     - 0.20 ns
     - 0.19 ns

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

The lane clock groups meet setup with more than 4 ns to spare. On the core clock, runs 3 and 4 have failing endpoints in all eight units (in the lanes, on the core side of the clock-compensation FIFO) and on the ``s_apb_prdata`` port. Paths out of the SRAM macros meet setup (worst 2.45 ns, from the RX buffer at 7.5 ns clock to output). Paths into them fail on the TX buffer read port.

Reading the slack
-----------------

The netlist has no buffer trees on nets that ABC left alone, and a net with 300 loads on a small driver shows 6 to 60 ns of delay. Nearly every failing path crosses one such net, usually a select that fans out to a wide mux. Where ABC did buffer a net, it built a chain of ``sg13g2_buf_1`` cells with two loads each, which adds about 0.1 ns per pair of loads. The layout flow removes both kinds before placement and buffers again. The reported slack therefore overstates most failures, and it moves by tens of nanoseconds between runs with small RTL changes (the rxchk path went from -43 to -95, -59 and -44 ns).

For each path we also give an estimate by hand, in which every stage with more than 32 loads is replaced by 1 ns for a buffer tree and the ABC chains are kept. This estimate is not a sign-off figure. The high fanout itself is still worth removing in the RTL, because a buffer tree costs about 1 ns of the cycle.

We tried OpenROAD ``repair_design`` on the unplaced run 1 netlist to buffer these nets, but it left the nets with about 290 loads as they were, so its result is not used.

Failing paths
-------------

These are the worst setup paths at the slow corner, one per unit of the endpoint, as written by ``make synth`` to ``build/syn/ysl_top/sta/setup_slow_<unit>.txt``. Slack is given for runs 1 to 4 in ns, and the estimate is for run 4.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start and end
     - Logic on the path
     - Slack, estimate
     - RTL fix
   * - rxchk
     - ``u_hold.desc_rd_idx`` to ``u_hold.g_bank[2].u_bank.rd_data[35]``
     - release window: 32:1 descriptor mux at ``rd_idx_reg``, ``x_end - rd_ptr_reg``, compare with 4, ``read_base`` select, bank address add, then the 32:1 read mux of the flop bank (select fanout 288)
     - -43.3, -95.3, -58.6, -44.5, about -2.5
     - Keep the X and Y descriptors (end pointer, accept bit) in registers, loaded from the next index when ``rd_idx_reg`` moves, so the release decision starts from flops. Register ``bank_rd_addr`` and ``bank_rd_en`` and read the banks in the next cycle, so the 32:1 read mux has the whole cycle.
   * - rxchk
     - ``u_hold.desc_rd_idx`` to ``u_unfrm.wr_ptr_reg`` (``start_reg`` in run 4)
     - ``desc_level = desc_wr_reg - desc_rd_idx`` in UNFRM, then the write pointer update
     - -11.3, -13.4, -13.3, -11.0, about -2.6
     - Keep the descriptor level as a counter in UNFRM, incremented on push and decremented by the ``idx_step`` that the hold buffer registers, instead of a subtraction from the read index.
   * - lane (new in run 3)
     - ``g_lane[0].u_lane.u_ccfifo.g_bank[3].u_fifo.rd_bin_reg[0]`` to ``g_lane[2].u_lane.u_ccfifo.g_bank[2].u_fifo.rd_bin_reg[2]`` (run 4 starts at ``g_lane[1].u_lane.u_ccfifo.rd_bank_reg[1]``)
     - per bank FIFO, Gray to binary of the synchronized write pointer, subtraction from ``rd_bin_reg`` and non-empty test, ``rd_avail`` of the clock-compensation FIFO, bond deskew and beat assembly over all lanes, ``ln_rx_pop`` back into every lane's bank FIFOs and their read pointers
     - -, -, -6.1, -5.5, about -2.9
     - Register ``rd_avail`` in ``ysl_lane_ccfifo``, as the unit contracts expect of a level. Compute it for the next cycle from the read pointers after this cycle's pop and the synchronized write pointers, so that bond's pop decision starts from flops. ``ysl_async_fifo`` can keep a registered non-empty flag for the same purpose.
   * - vcbuf (from retry)
     - ``u_retry.free_index_reg[0]`` (merged with ``acked_seq_reg[0]``) to the TX buffer macro ``u_vcbuf.u_tx.g_bank[2]...u_macro/B_MEN``
     - ``rep_ahead = last_rep_reg - acked_seq_reg`` (fanout 376), compare for ``window_room``, ``st_room_data`` (not registered), framer start decision, ``frm_start`` and ``frm_rd_en``, TX buffer read address and enable into the macro (0.5 ns setup)
     - -17.7, -17.5, -16.1, -17.3, about -2.8
     - Register ``st_room_data``, ``st_room_bc`` and ``st_room_fct`` in retry, as the unit contracts expect of a level. Check that the margin between 60 and 63 items covers what txfrm can start in the cycle of lag. Split the 376-load ``acked_seq_reg`` into copies per use.
   * - vcbuf
     - ``u_tx.g_in[5].u_in.wr_ptr`` to ``u_tx.ws_end_pos_reg[6]``
     - ``head_slot`` rotation and ``head_last`` in the input stager, write arbitration (``write_chan``), 8:1 channel mux (select fanout 324), ``write_end_word``, 7-bit add
     - -21.5, -24.3, -19.0, -18.9, about -2.6
     - Register the write arbitration: pick ``write_chan`` and latch its ``write_num``, ``write_ptr``, ``write_last`` and entries in one cycle, and form bank enables, addresses and ``ws_end_pos`` in the next. The stager can also register its bank view so that ``head_last`` is a flop.
   * - txfrm
     - ``u_queue.head_index_reg[0]`` to ``u_queue.head_index_reg[1]``
     - 32:1 mux of 41-bit queue entries at ``head_index_reg`` (fanout 505), packer take decision, ``head_next`` add
     - -13.8, -12.4, -14.3, -12.1 (into ``u_pack.beat_bch_reg``), about +0.6
     - Keep registered copies of the class bits of the four head entries, loaded when the heads move, so the packer decides from flops. The full 41-bit entry mux then only feeds ``beat_word_reg``.
   * - ``s_apb_prdata``
     - run 2 and 3: ``u_retry.free_index_reg[0]`` to ``s_apb_prdata[22]``. Run 4: ``s_apb_paddr[3]`` to ``s_apb_prdata[6]``
     - runs 2 and 3: the ``acked`` arithmetic in retry and the mgmt read mux. Run 4: address decode (fanout 128) and the read mux, a path from port to port that has 4.2 ns between the two outside budgets
     - met (registered), -15.0, -14.8, -9.7, about -1.6
     - Commit ``b0d100d`` reads live status through flops, which removed the retry part. The read data must also come from a register: load ``read_value`` into a read register in the APB setup phase (``psel`` high, ``penable`` low) and drive ``s_apb_prdata`` from it in the access phase, or use the one wait state the specification allows.
   * - retry (from txfrm)
     - ``u_txfrm.u_queue.head_index_reg[0]`` to ``u_retry.timer_reg[2]``
     - 32:1 queue entry mux, item report to retry, sequence compare as a ripple chain, ACK timer update
     - not the worst, -14.9, no path in runs 3 and 4
     - None. Runs 3 and 4 have no path from the queue heads into retry.
   * - retry, txfrm, qos, vcbuf RX (from retry)
     - ``u_retry.free_index_reg[0]`` to ``u_retry.timer_reg[10]``, ``u_txfrm.u_src.d1_num_reg[1]``, ``u_qos.take_chan_reg[1]``, ``u_vcbuf.u_rx.g_chan[7].avail_reg[9]``
     - the same ``acked`` arithmetic and room decision, ``frm_start`` to qos, the framer source and the buffers in the same cycle
     - -13.3, -13.1, -14.1, -13.5, about +1.0 to +2.3
     - Fixed with the retry room row above.
   * - bond (from txfrm, new in run 3)
     - ``u_txfrm.u_queue.head_index_reg[0]`` to ``u_bond.u_ctrl.lctl_req``
     - the queue entry mux, ``lctl_sent`` into the lane-set control request
     - -, -, -11.6, -10.4, about +2.2
     - Fixed with the txfrm row above.
   * - rxchk (from txfrm)
     - ``u_txfrm.u_queue.head_index_reg[0]`` to ``u_judge.nack_seq``
     - the queue entry mux, ``ack_sent`` or ``nack_sent`` into JUDGE
     - -10.6, -10.7, -12.6, -11.2, about +1.4
     - Fixed with the txfrm row above.
   * - rxchk
     - ``u_demux.rd_ptr_reg[0]`` to ``u_demux.break_reg``
     - DEMUX read pointer (fanout 163) into the split decision
     - -1.7, -1.3, -1.6, -1.6, about +4.1
     - None needed beyond buffering.
   * - mgmt
     - run 3: ``s_apb_paddr[2]`` to ``u_mgmt.counter_reg[2][14]``. Run 4: ``u_retry.free_index_reg[0]`` to ``u_mgmt.outstanding_reg[6]``
     - address decode (fanout 107) into a register write enable. Run 4: the ``acked`` arithmetic into the new status register
     - not the worst, -0.1, -0.7, -9.4, about +4.8
     - None needed beyond buffering and the retry room row above.

By the run 4 estimates, six paths fail even once their nets are buffered: the rxchk hold buffer read, the UNFRM descriptor level, the lane FIFO level into bond's pop, the retry room flag into the TX buffer read, the vcbuf TX write and the APB read data port. The txfrm queue head sits within 1 ns of the limit. Each needs the change above. The clock is not relaxed and no exception covers these paths.

Run 5, after the timing fixes
-----------------------------

The fixes of the table above were made in the RTL of rxchk (registered descriptor copies and hold buffer read address, descriptor level counter), retry (registered intake, registered room flags, copies of ``acked``, registered ``outstanding``), txfrm (registered class bits of the queue heads), vcbuf (registered TX write arbitration), the lanes (registered head view of the clock-compensation FIFO) and mgmt (status through flops, one APB wait state). Run 5 is ``make synth`` on ``d1ea207``, which has all of them except the APB wait state.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run 5 (``d1ea207``)
   * - Cells (of which ``sg13g2_buf_1``)
     - 344,656 (166,180)
   * - Area, macros included
     - 7.36 mm²
   * - Setup WNS ``clk``, ``tx_lane_clk``, ``rx_lane_clk0`` to ``3``
     - -38.58, 4.82, 6.48 to 6.78 ns
   * - Failing setup endpoints on ``clk``
     - lanes 5,300, vcbuf 3,219, txfrm 1,737, rxchk 891, mgmt 504, bond 318, retry 295, qos 280, ports 32
   * - Hold WNS ``clk``, ``tx_lane_clk``
     - -0.27, -0.09 ns

The worst path of every core-clock unit now starts at ``u_mgmt.u_link.link_reset``, whose unbuffered net drives 572 loads and then 830 through one NAND, so it takes 33 ns before any logic. The paths of the previous table no longer lead their units. In the lanes, the worst paths run from ``u_bond.u_rx.rx_set`` (385 loads) into the new head registers of the clock-compensation FIFOs. We did not redo the estimate after buffering for this run, so the design must be taken as failing timing at 96 MHz until layout with buffering, or a further RTL change, shows otherwise. The next RTL changes are a local register of ``link_reset`` in each unit, which cuts its fanout as a reset tree would, and copies of ``rx_set`` per lane.

Hold
----

Hold is pre-CTS with ideal clocks. The failing core-clock paths go from ``u_vcbuf.u_rx.wb_data_reg`` into the RX buffer macro data inputs, whose hold time at the fast corner is longer than a flop's clock to Q. Hold repair in the layout flow is meant to add delay there, which has not been run. On the lane TX clock, ``phy_tx_data`` and ``phy_tx_k`` go straight from a flop to the port, and the flop's clock to Q at the fast corner (0.11 ns) is below the 0.2 ns outside hold time. The same repair would add a delay cell there. Hold is reported but not counted as a failure of ``make synth``, because it depends on the clock tree that is built in layout.

Not run
-------

- Placement, clock tree, routing and timing with wires (``make pnr``).
- The typical corner.
- Synthesis of single units. The whole design parsed in every run, so every unit was timed inside ``ysl_top``. ``SYN_TOP`` can name another top, but the SDC is written for the ports of ``ysl_top``, so a unit alone would need its own constraints.
- FSM extraction (see above).
- The gate-level netlist test.
