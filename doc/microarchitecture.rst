Yonne-SLC microarchitecture
===========================

The block runs on the core clock ``clk`` and moves one beat of four 32-bit words per cycle. Eight units sit in ``ysl_top``. This note gives the contracts between them. A unit may assume what its neighbours promise here and nothing more. Signals named in the same row belong to one interface. Unless stated, a level signal is registered in the unit that drives it, a pulse lasts one cycle, and word 0 of a four-word vector is bits [31:0].

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``ysl_vcbuf``
     - AXI ports, transmit and receive buffers, broadcast FIFOs, far-end credit, token requests
   * - ``ysl_qos``
     - channel of the next data frame
   * - ``ysl_txfrm``
     - outgoing word stream: frames, sequence numbers, CRC, control merge, idle frames, replay path
   * - ``ysl_retry``
     - retry stores, seq table, acknowledgement control, replay source, ACK timeout
   * - ``ysl_rxchk``
     - DEMUX, UNFRM, ANLS, JUDGE, hold buffer, receive sequence state, ACK and NACK requests
   * - ``ysl_bond``
     - striping, markers, deskew, lane-set handshake, failover, empty-beat rule
   * - ``ysl_lane`` (four)
     - word alignment, lane words, TX FIFO and clock-compensation FIFO, lane init, standby, error counts
   * - ``ysl_mgmt``
     - APB registers, counters, interrupt, link reset and escalation, lane-count policy

Link reset
----------

``ysl_mgmt`` drives ``link_reset`` from a flop, high for 16 cycles. Every module that uses it registers it on entry into its own copy (``link_reset_reg``), and a module whose copy would reach more than about 100 flops takes several parallel copies, one per flop group (one per channel for the channel counters in vcbuf, for example). No copy is taken from another copy, so every copy is exactly one cycle behind ``link_reset`` and all copies agree in every cycle. The copies carry the ``keep`` attribute, because synthesis would otherwise merge identical flops back into one net. The escalation counters and the lane-count policy in mgmt act on a copy too, so ``link_reset`` itself drives only the copies and the flops that time the 16 cycles.

A unit acts on its copy, so it enters the link reset one cycle after its ``link_reset`` input rises and leaves it one cycle after the input falls. A unit testbench that drives ``link_reset`` sees the same lag. While its copy is high, a unit returns its link state to the values after ``rst_n``, except as the interface specification keeps (buffered packets, registers). ``rst_n`` is not copied and acts at once. ``link_fresh`` stays high from the start of a link reset until ``link_up`` rises. ``link_up`` is driven by ``ysl_bond``: it rises when a lane of the set reaches ACTIVE and falls only at a link reset or link failure. Units other than lanes send nothing while ``link_up`` is low.

qos and txfrm
-------------

- ``grant_valid`` and ``grant_chan`` are registered. ``grant_valid`` is low in every cycle in which the granted channel is not ready (``tx_ready``) or ``cfg_sched`` bars it in ``slot_now``. The schedule is read from ``cfg_sched`` in that cycle, so a schedule write that bars the channel withdraws the grant at once.
- ``grant_take`` is a pulse in the cycle txfrm starts a data frame on ``grant_chan`` (the cycle of ``frm_start``). It is only given while ``grant_valid`` is high. qos then updates the reservation credits and holds ``grant_valid`` low in the next cycle.
- Every decision is taken on the credits after all earlier ``grant_take`` pulses. While the set of eligible channels stays the same, ``grant_valid`` is high again no later than five cycles after a ``grant_take``, and no later than five cycles after the set last changed. The eligible set seen by the decision may be up to three cycles old, and a schedule write reaches it one cycle later still.
- ``slot_now`` counts ``SLOT_LEN`` cycles per slot from the end of ``rst_n`` or of a link reset. A link reset also returns every reservation credit to zero, and the round robin then starts at channel 0.

vcbuf and txfrm
---------------

- ``tx_ready[c]`` and ``tx_len[c]`` (1 to 64) are registered and in cycle t+1 reflect every ``frm_start`` of cycle t. ``tx_len`` is the length of the frame the channel would send now (smallest of 64, words waiting, far-end credit).
- ``frm_start`` with ``frm_start_chan`` and ``frm_start_len`` (the ``tx_len`` of that channel seen in that cycle) opens a frame. vcbuf charges the far-end credit by the length and hands the next ``frm_start_len`` words of the channel to this frame.
- ``frm_rd_en`` with ``frm_rd_chan`` and ``frm_rd_num`` (1 to 4) reads the next words of the open frame. ``frm_rd_valid``, ``frm_rd_data`` and ``frm_rd_tag`` return them two cycles later (t+2), word 0 first. txfrm reads exactly ``frm_start_len`` words per frame and may read in the ``frm_start`` cycle. Reads are never refused. The buffer space is freed as words are read.
- A tag is {last, error end, valid bytes - 1}. txfrm places an EOP after each word whose tag has last set.
- ``bc_tx_valid``, ``bc_tx_data`` and ``bc_tx_ready`` are a first-word-fall-through valid and ready pair. ``bc_tx_valid`` is high only while broadcast credit is available and the link is up. vcbuf spends one message of credit per pop.
- ``fct_req[c]`` (c = 8 for broadcast) is a level asking for a token. ``fct_sent`` with ``fct_sent_chan`` is a pulse when txfrm sends a new FCT. ``fct_req`` in cycle t+1 reflects an ``fct_sent`` of cycle t.

rxchk and bond
--------------

- ``rx_beat_valid`` with ``rx_beat_data``, ``rx_beat_k`` and ``rx_beat_err`` may be high in every cycle. rxchk has no back-pressure toward bond.
- ``rx_break`` is a pulse that acts before the beat of the same cycle. rxchk judges it as an error and discards any open frame.

rxchk and vcbuf
---------------

- ``rxw_valid[i]``, ``rxw_chan``, ``rxw_data`` and ``rxw_tag`` carry up to four words of accepted data frames per cycle, in wire order from slot 0, with the tag built from the EOP words. At most two channels appear in one cycle, and the words of each channel are contiguous. There is no back-pressure: vcbuf takes every word in the cycle it is offered (DR-9).
- ``rxb_valid`` with ``rxb_data`` carries one accepted broadcast message.
- ``fct_rx_valid`` with ``fct_rx_chan`` is a pulse for each accepted FCT. It adds 64 words (or 8 broadcast messages) of far-end credit.
- vcbuf owns the receive credit check. A word beyond the credit its channel granted is not written. Space is returned to the token count when a word leaves on ``m_axis``, not when it is fetched from the RAM into the output ring. A link reset sets the count to the buffer size less the words still in the RAM, the ring and the output register. ``evt[YSL_EV_RX_OVERRUN]`` is raised in the first cycle of each run of cycles in which a channel has words refused, so a frame beyond credit counts once as long as rxchk passes its words in consecutive cycles.

rxchk and txfrm
---------------

- ``ack_due`` is a level. ``rx_pol`` and ``rx_seq`` are the current ``p_rx`` and ``snc_rx``. txfrm builds ACK(``rx_pol``, ``rx_seq``) with the values of the cycle the word enters a beat and pulses ``ack_sent`` in that cycle. ``ack_due`` falls in the next cycle unless a new reason arrived.
- ``nack_due`` is a level with ``nack_pol`` and ``nack_seq`` stable while it is high. txfrm pulses ``nack_sent`` when it places the NACK, and ``nack_due`` falls in the next cycle.

rxchk and retry
---------------

- ``fb_valid`` with ``fb_nack``, ``fb_pol`` and ``fb_seq`` is a pulse for each ACK or NACK received with good CRC, at most one per cycle, in wire order. Polarity is not filtered here. retry checks it when its layer 1 takes the feedback.

txfrm and retry
---------------

- ``st_wr_en[i]`` with ``st_wr_entry`` appends up to four entries per cycle to the data store, slot 0 first. Entries are {K flags, word}. A new data frame is written as SDF, data and EOP words, and its EDF as an end entry: K flags 0001, byte 0 0xFB, byte 1 {0, sequence}, bytes 2 and 3 zero. Replayed frames are not written again.
- ``st_bc_wr`` with ``st_bc_data`` stores a new broadcast message, and ``st_fct_wr`` with ``st_fct_chan`` a new FCT, each in the cycle its item is reported.
- ``item_valid[j]``, ``item_kind`` (2 bits each, ``YSL_ITEM_*``) and ``item_seq`` (7 bits each) report up to two new items per cycle in wire order, slot 0 first, in the cycle the beat carrying the word (EDF, EBF or FCT) enters txfrm's output register. A data frame's end entry is written no later than its report. ``snc_tx`` is the last sequence number assigned.
- ``st_pend_items`` (0 to 6) counts the items txfrm has started and not reported before this cycle. ``st_pend_data`` counts the data-store entries those items still owe. A data frame owes 2 + 2 x ``frm_start_len`` entries from the cycle after its start, gives one back for each data word pushed to the word queue without a packet end, and one for each entry written. Both are registered in txfrm and are never below the true value.
- ``st_room_data``, ``st_room_bc`` and ``st_room_fct`` are registered levels. retry adds the pending counts to its own and offers room only if the item txfrm may start in the cycle the flag is formed and one more item both fit. A flag is high only with at most 61 items counted and, for its store, at most 884 data entries (1,024 less a maximal frame of 130 and a short frame of 10), 14 broadcast messages or 62 FCTs. The short frame holds because a data frame of more than four words keeps the source from starting anything in the next cycle. txfrm checks the flag when it starts an item.
- When a wanted item is blocked and every started item has been reported, txfrm sends FULL, so FULL carries the newest sequence number.
- After an FCT, a data or broadcast frame that can start goes before the next FCT while at most two tokens are asked for, because two FCTs cannot share a beat and the first would leave three NULLs. With more tokens waiting, FCTs go back to back, so a backlog such as the one after link init drains.
- ``p_tx`` is owned by retry. It toggles in the cycle after ``rp_start``.
- ``rp_req`` is a level asking for a replay. txfrm answers with an ``rp_start`` pulse at the next frame boundary (at once inside a replayed frame) once its beat register is empty, in the cycle its beat carries RETRY with polarity ``!p_tx``, and asks bond for a marker beat before that beat. ``rp_req`` falls in the cycle after ``rp_start``, and ``rp_active`` is high from the cycle after ``rp_start`` until the replay ends. During ``rp_active`` txfrm sends no new item and no FULL.
- ``rp_valid``, ``rp_data`` (four entries), ``rp_num`` (1 to 4) and ``rp_ready``: the replay stream, taken whole when valid and ready are both high. Data-store entries come as stored. A broadcast item comes as SBF, two data words and an end entry with byte 0 0xFD. An FCT comes as one entry holding the FCT word with its channel and sequence. txfrm regenerates polarity, EDF and EBF CRC-16 and CRC-8 on every replayed item.

txfrm and bond
--------------

- ``tx_beat_valid``, ``tx_beat_data``, ``tx_beat_k`` and ``tx_beat_mark`` with ``tx_beat_ready`` are a valid and ready pair with stable payload. ``tx_beat_mark`` asks for a marker beat ahead of this beat. A beat is never all NULL.
- ``bound_req`` is a level from bond asking for a frame boundary. txfrm finishes the frame in progress, closes its beat with NULL, holds the next frame and raises ``bound_ack``, which stays high until ``bound_req`` falls. bond may drop ``bound_req`` before ``bound_ack`` rises, when a failover has switched on a marker beat that fell due first, and txfrm then goes on as before the request.
- A beat with ``tx_beat_mark`` set, or any beat when the periodic marker is due, may wait while a lane of the set has left ACTIVE and the failover set is not chosen yet, because no marker may name the lost lane.
- ``lctl_req`` with ``lctl_type`` and ``lctl_mask`` is a level asking for a lane-set control. ``lctl_sent`` is a pulse when it is placed.

bond and lanes
--------------

- TX: ``ln_tx_valid[i]`` with ``ln_tx_num`` (1, 2 or 4), ``ln_tx_data`` and ``ln_tx_k`` appends words to lane i's TX FIFO, word 0 first. There is no ready. ``ln_tx_level`` counts the word pairs written and not yet read by the lane TX side, rounded up, at least the true value, saturating at 15, and reflects a write of cycle t from cycle t+1. The lane FIFO holds 32 words. The level reaches bond about ten core cycles after the lane TX side reads, through the FIFO's pointer synchronizer, so bond sets its queue limit (10 to 26 words) from the drain it measures every 16 cycles, and writes only while twice the level plus the words stays within it. A lane that is not ACTIVE drops every word written to it.
- RX: ``ln_rx_avail`` (0 to 4, saturating) is the number of words at the head of the lane's clock-compensation FIFO, and ``ln_rx_data``, ``ln_rx_k`` and ``ln_rx_err`` (code error per word) are those words, word 0 first. ``ln_rx_pop`` (0 to ``ln_rx_avail``) consumes words, and the head moves in the next cycle. Only words received while the lane is ACTIVE appear, markers included. ``ln_rx_avail`` is zero in every cycle in which ``ln_state`` is not ACTIVE, because bond registers the lane states before its pop decision and relies on the FIFO to hide the words of a lane that has just left ACTIVE.
- ``ln_state`` is the lane state in the core domain. ``ln_enable``, ``ln_standby_req`` and ``ln_wake_req`` are levels from bond. A two-lane set may be any pair of lanes.

mgmt
----

mgmt counts the ``evt`` pulses of every unit (a bit per event, defined in ``ysl_defs.vh``), drives the configuration from its registers, and holds the registers of the interface specification.

- An APB transfer is a setup cycle and two access cycles. ``s_apb_pready`` is low in the first access cycle and high in the second, with ``s_apb_prdata`` and ``s_apb_pslverr`` from flops. A write takes effect at the end of the cycle in which ``s_apb_pready`` is high, and that is the cycle in which a counter clear or an IRQ_STATUS clear meets an event.
- ``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE taken straight from their flops. A status bit is set in the cycle after its event, and ``irq`` falls in the cycle after the write that clears the last enabled bit. ``irq`` and ``s_apb_pready`` are low in every cycle of ``rst_n``.
- A link reset starts in the cycle after its cause and lasts 16 cycles. A cause that arrives while ``link_reset`` is high starts no second one. Every cause starts exactly one, and ``link_reset`` never rises without one.
- The NACK count runs in a fixed window that opens at the first NACK sent and lasts ``NACK_WINDOW`` times 16 cycles. A link reset follows the NACK that brings the count to ``NACK_LIMIT`` inside the window. The replay count grows with each replay that ``ysl_retry`` reports as without progress and is cleared by any ACK taken. ``retry_hold`` stops both counts. With ``CTRL.ESC_EN`` clear, neither count nor a flow-control error causes a link reset. A software request, a wake timeout (``YSL_EV_LINK_LOST``) and a fresh INIT word with the link up cause one whatever ``ESC_EN`` holds.
- ``lanes_want`` starts at 1. It doubles in the cycle after occupancy has been above HIGH for ``UP_HOLD`` + 1 cycles in a row, and halves in the cycle after occupancy has been below LOW for ``DOWN_HOLD`` + 1 cycles in a row. Occupancy equal to a watermark is neither above nor below it. The count never exceeds ``LANES_MAX`` or the largest of 4, 2 and 1 that the enabled lanes allow, and a limit written below the count takes effect within three cycles. A ``LANES_MIN`` above the count raises it to that minimum, within the same limits, in three cycles or less.

Clock gates
-----------

Every pipeline stage and flop storage group sits behind ``ysl_clock_gate``, enabled only in cycles in which it loads. RAMs are enabled only on access. A gate's enable port is named ``en``, so a testbench can count disabled cycles.

The gate's ``FLOPS`` parameter is the number of flops on its gated clock. It only weights the power figure, but ``make elab`` checks it:

- ``syn/gate_count.tcl`` reads the synthesis build with the gate as a black box, so every instance keeps its parameter and its ``gclk`` net, flattens the design, removes constant and unused flops as synthesis would, and writes the flops and gates to ``build/elab/gates.json``.
- ``syn/gate_count.py`` counts the flops on every ``gclk`` net and fails on any gate whose ``FLOPS`` differs. Arrays are read as flops. The RAMs above 4,096 bits are SRAM macros in this build and count nowhere, because their behavioural models in simulation are not flops of the chip.
- Flops on a clock port (``clk``, ``tx_lane_clk``, ``rx_lane_clk``) are free-running. ``syn/free_running.tsv`` classes them by module and register name as control state or as storage and pipeline, and a flop that no row matches counts as storage and pipeline.
- The counts per clock go into ``dv/tb/gate_flops.h``, which the link testbench includes. ``make elab`` fails when that file is out of date, and ``make gate-table`` rewrites it. A change that adds or removes flops on a free-running clock therefore needs ``make gate-table`` and, for control state, a row in the table and a line in the specification.

The link testbench binds a counter to every gate (``dv/sva/ysl_gate_count.sv``). Each counts the cycles of the gate's input clock and the pulses of its gated clock in the measuring window, and ``dv/tb/gate_count.cpp`` adds the free-running storage and pipeline flops as never disabled. The report lists the units and gates with the most enabled flop-cycles, and a second line gives the share with the control state counted as never disabled, for information.

The groups below are storage or pipeline on the free-running core clock and so count against the figure. Each could sit behind a gate of its own.

- ``ysl_bond_rx``: the deskew pop register and the received beat (296 flops).
- ``ysl_rxchk_anls``: the running CRC-16 and the fields passed to JUDGE (40).
- ``ysl_txfrm_finish`` and ``ysl_txfrm_src``: the running CRC-16 and the idle-frame LFSR (48).
- ``ysl_mgmt``: the APB read data (32).
