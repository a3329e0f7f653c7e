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

Timing rules
------------

The core clock leaves 10.4 ns at the slow corner, and a wire across the die takes several nanoseconds of it. So no path may cross a unit boundary with logic on both sides, and the rules below hold in every unit.

- Every output of the eight units, and every output port of ``ysl_top``, is the output of a flop or a constant. A same-cycle handshake between units becomes a registered valid and ready with a skid register behind the ready, or a pulse that the receiver sees one cycle later while the sender masks the stale request for that cycle, or a count or flag computed a cycle ahead. The interfaces below say which. ``make elab`` checks this rule and fails on any unit output that is not a flop output and is not listed under `Timing exceptions`_.
- Every SRAM macro input (address, select, write enable, mask, data) comes straight from a flop of its own, and every macro output goes into a flop through at most a 2:1 mux.
- No select signal drives more than about 64 mux inputs. A flop array read through a moving pointer gets a registered read or replicated select copies.
- Every ``cfg_*`` input is registered on entry into the unit that uses it, so a register write takes effect two cycles after the APB access that writes it completes.
- An add or compare in one cycle stays within 16 bits, because synthesis builds ripple adders.

Resets
------

``ysl_top`` registers ``rst_n``, ``tx_lane_rst_n`` and each ``rx_lane_rst_n[i]`` once, each in its own clock, and every unit's reset input comes from that flop. Inside, a unit takes registered copies of its reset input with ``ysl_reset_copy``, one per flop group, so that no copy drives more than about 64 flops, and every reset load of the unit uses a copy. All copies of one domain are two flops behind the port, so every unit of that domain enters and leaves reset in the same cycle and no two copies ever disagree.

A flop that drives a port or a handshake toward another domain and must be inactive while the logic behind it is in reset (``s_axis_tready``, ``m_axis_tvalid``, ``s_bc_tready``, ``m_bc_tvalid``, ``s_apb_pready``, ``irq``, ``phy_tx_data``, ``phy_tx_k``, ``phy_powerdown``) is reset by the unit's reset input itself, one cycle ahead of the copies. It is therefore inactive in every cycle in which any copy of its domain is in reset, and it can become active at the earliest in the first cycle in which the logic behind it is out of reset.

``ysl_mgmt`` drives ``link_reset`` from a flop, high for 16 cycles. Every unit takes its copies of it with ``ysl_reset_copy`` as well, one cycle behind ``link_reset``, no copy with more than about 64 loads, and all copies agree in every cycle. The escalation counters and the lane-count policy in mgmt act on a copy too.

A unit acts on its copy, so it enters the link reset one cycle after its ``link_reset`` input rises and leaves it one cycle after the input falls. A unit testbench that drives ``link_reset`` sees the same lag. While its copy is high, a unit returns its link state to the values after ``rst_n``, except as the interface specification keeps (buffered packets, registers). ``link_fresh`` stays high from the start of a link reset until ``link_up`` rises. ``link_up`` is driven by ``ysl_bond``: it rises when the first lane set has been chosen after a link reset and falls only at a link reset or link failure. Units other than lanes send nothing while ``link_up`` is low.

qos and txfrm
-------------

- ``grant_valid`` and ``grant_chan`` come from flops. ``grant_valid`` high in cycle t means that the channel was ready in qos's view of ``tx_ready`` in cycle t-1, that qos's registered copy of ``cfg_sched`` allows it in the slot of cycle t, and that qos has seen no ``grant_take`` for this grant. qos looks one cycle ahead at the slot counter, so ``grant_valid`` is low in the first cycle of a slot that bars the channel.
- ``grant_take`` comes from a flop. It is high in cycle t+1 when txfrm started a data frame in cycle t on the grant it saw in cycle t, and it is the same cycle as ``frm_start`` at vcbuf. txfrm does not start a frame in cycle t+1 on the grant it took in cycle t. qos then updates the reservation credits and holds ``grant_valid`` low from cycle t+2 until its next decision.
- qos never grants a channel on a view of ``tx_ready`` taken before that view reflects the channel's last ``frm_start`` (see vcbuf and txfrm). Every decision is taken on the credits after all earlier ``grant_take`` pulses. While the set of eligible channels stays the same, ``grant_valid`` is high again no later than six cycles after a ``grant_take``, and no later than six cycles after the set last changed.
- ``slot_now`` counts ``SLOT_LEN`` cycles per slot from the end of ``rst_n`` or of a link reset. A link reset also returns every reservation credit to zero, and the round robin then starts at channel 0.

vcbuf and txfrm
---------------

Cycles below are counted at vcbuf. A decision txfrm takes in cycle t reaches vcbuf in cycle t+1.

- ``tx_ready[c]`` and ``tx_len[c]`` (1 to 64) come from flops and in cycle s+1 reflect every ``frm_start`` that vcbuf saw in cycle s. ``tx_len`` is the length of the frame the channel would send now (smallest of 64, words waiting, far-end credit).
- ``frm_start`` with ``frm_start_chan`` and ``frm_start_len`` comes from flops and opens a frame. ``frm_start_len`` is the ``tx_len`` of that channel that txfrm saw when it decided. vcbuf charges the far-end credit by the length and hands the next ``frm_start_len`` words of the channel to this frame.
- ``frm_rd_en`` with ``frm_rd_chan`` and ``frm_rd_num`` (1 to 4) comes from flops and reads the next words of the open frame. ``frm_rd_valid``, ``frm_rd_data`` and ``frm_rd_tag`` come from flops and return them three cycles after vcbuf sees the read (s+3), word 0 first, so four cycles after txfrm's decision. txfrm reads exactly ``frm_start_len`` words per frame and may read in the cycle vcbuf sees ``frm_start``. Reads are never refused. The buffer space is freed as words are read.
- A tag is {last, error end, valid bytes - 1}. txfrm places an EOP after each word whose tag has last set.
- ``bc_tx_valid`` and ``bc_tx_data`` come from flops and show the head broadcast message. ``bc_tx_pop`` comes from a flop and is high for one cycle in the cycle after txfrm takes the message. vcbuf pops the message in the cycle it sees the pulse, and ``bc_tx_valid`` and ``bc_tx_data`` reflect the pop from the next cycle. txfrm therefore ignores ``bc_tx_valid`` in the cycle after it takes a message. ``bc_tx_valid`` is high only while broadcast credit is available and the link is up. vcbuf spends one message of credit per pop.
- ``fct_req[c]`` (c = 8 for broadcast) is a level from a flop asking for a token. ``fct_sent`` with ``fct_sent_chan`` comes from a flop and is high in the cycle after txfrm sends a new FCT. ``fct_req`` in cycle s+1 reflects an ``fct_sent`` seen in cycle s, so txfrm ignores ``fct_req`` of that channel in the cycle after it sends the FCT.

rxchk and bond
--------------

- ``rx_beat_valid`` with ``rx_beat_data``, ``rx_beat_k`` and ``rx_beat_err`` may be high in every cycle. rxchk has no back-pressure toward bond.
- ``rx_break`` is a pulse that acts before the beat of the same cycle. rxchk judges it as an error and discards any open frame.
- ``tx_set_change`` comes from a bond flop and is high for one cycle when bond's transmitter sends the marker beat that switches to a new lane set, planned or after a failover. While recovering, rxchk makes its current NACK due again on it, because a NACK sent before the switch may have reached a far receiver that was still realigning and been lost there.

rxchk and vcbuf
---------------

- ``rxw_valid[i]``, ``rxw_chan``, ``rxw_data`` and ``rxw_tag`` carry up to four words of accepted data frames per cycle, in wire order from slot 0, with the tag built from the EOP words. At most two channels appear in one cycle, and the words of each channel are contiguous. There is no back-pressure: vcbuf takes every word in the cycle it is offered (DR-9).
- ``rxb_valid`` with ``rxb_data`` carries one accepted broadcast message.
- ``fct_rx_valid`` with ``fct_rx_chan`` is a pulse for each accepted FCT. It adds 64 words (or 8 broadcast messages) of far-end credit.
- vcbuf owns the receive credit check. A word beyond the credit its channel granted is not written. Space is returned to the token count when a word leaves on ``m_axis``, not when it is fetched from the RAM into the output ring. A link reset sets the count to the buffer size less the words still in the RAM, the ring and the output register. ``evt[YSL_EV_RX_OVERRUN]`` is raised in the first cycle of each run of cycles in which a channel has words refused, so a frame beyond credit counts once as long as rxchk passes its words in consecutive cycles.

rxchk and txfrm
---------------

- ``ack_due`` is a level from a flop. ``rx_pol`` and ``rx_seq`` are the current ``p_rx`` and ``snc_rx``, from flops. txfrm builds ACK(``rx_pol``, ``rx_seq``) with the values of the cycle the word enters a beat, and ``ack_sent`` comes from a flop, high in the next cycle. ``ack_due`` falls in the cycle after rxchk sees ``ack_sent`` unless a new reason arrived, so txfrm ignores ``ack_due`` in the cycle after it places an ACK.
- ``nack_due`` is a level from a flop with ``nack_pol`` and ``nack_seq`` stable while it is high. ``nack_sent`` comes from a flop, high in the cycle after txfrm places the NACK, and ``nack_due`` falls in the cycle after rxchk sees it. txfrm ignores ``nack_due`` in the cycle after it places a NACK.

rxchk and retry
---------------

- ``fb_valid`` with ``fb_nack``, ``fb_pol`` and ``fb_seq`` is a pulse for each ACK or NACK received with good CRC, at most one per cycle, in wire order. Polarity is not filtered here. retry checks it when its layer 1 takes the feedback.

rxchk and mgmt
--------------

- UNFRM counts a frame damaged by invalid words at its first invalid word, when it marks the frame bad, so the frame counts once in ``evt[YSL_EV_CRC_ERR]`` whether the next frame start, its own frame end, a RETRY or a break then drops it. This holds for data, broadcast and idle frames, and a frame that a framing error has already marked bad counts only in ``evt[YSL_EV_FRAMING_ERR]``.
- The damage event leaves UNFRM from a flop and joins the JUDGE events in the ``evt`` register, one cycle ahead of the error of the same sub-beat in JUDGE. Events of one kind in one cycle give one pulse, so two frames damaged in one sub-beat, or a damaged frame and a CRC error that JUDGE raises in the same cycle, count once together.

txfrm and retry
---------------

- ``st_wr_en[i]`` with ``st_wr_entry`` appends up to four entries per cycle to the data store, slot 0 first. Entries are {K flags, word}. A new data frame is written as SDF, data and EOP words, and its EDF as an end entry: K flags 0001, byte 0 0xFB, byte 1 {0, sequence}, bytes 2 and 3 zero. Replayed frames are not written again.
- ``st_bc_wr`` with ``st_bc_data`` stores a new broadcast message, and ``st_fct_wr`` with ``st_fct_chan`` a new FCT, each in the cycle its item is reported.
- ``item_valid[j]``, ``item_kind`` (2 bits each, ``YSL_ITEM_*``) and ``item_seq`` (7 bits each) report up to two new items per cycle in wire order, slot 0 first, in the cycle the beat carrying the word (EDF, EBF or FCT) enters txfrm's output register. A data frame's end entry is written no later than its report. ``snc_tx`` is the last sequence number assigned.
- ``st_pend_items`` (0 to 6) counts the items txfrm has started and not reported before this cycle. ``st_pend_data`` counts the data-store entries those items still owe. A data frame owes 2 + 2 x ``frm_start_len`` entries from the cycle after its start, gives one back for each data word pushed to the word queue without a packet end, and one for each entry written. Both are registered in txfrm and are never below the true value.
- ``st_room_data``, ``st_room_bc`` and ``st_room_fct`` are registered levels. retry adds the pending counts to its own and offers room only if the item txfrm may start in the cycle the flag is formed and one more item both fit. A flag is high only with at most 61 items counted and, for its store, at most 884 data entries (1,024 less a maximal frame of 130 and a short frame of 10), 14 broadcast messages or 62 FCTs. The short frame holds because a data frame of more than four words keeps the source from starting anything in the next cycle. txfrm checks the flag when it starts an item.
- When a wanted item is blocked and every started item has been reported, txfrm sends FULL, so FULL carries the newest sequence number.
- After an FCT, a data or broadcast frame that can start goes before the next FCT while at most two tokens are asked for, because two FCTs cannot share a beat and the first would leave three NULLs. With more tokens waiting, FCTs go back to back, so a backlog such as the one after link init drains.
- ``p_tx`` is owned by retry. It toggles in the cycle after retry sees ``rp_start``.
- ``rp_req`` is a level asking for a replay. txfrm decides to start the replay at the next frame boundary (at once inside a replayed frame) once its beat register is empty, in the cycle its beat carries RETRY with polarity ``!p_tx``, and asks bond for a marker beat before that beat. ``rp_start`` comes from a flop and is high in the cycle after that decision. ``rp_req`` falls in the cycle after retry sees ``rp_start``, and ``rp_active`` is high from the cycle after retry sees ``rp_start`` until the replay ends. txfrm ignores ``rp_req`` in the cycle after its decision, and from its decision until ``rp_active`` falls it sends no new item and no FULL.
- ``rp_valid``, ``rp_data`` (four entries), ``rp_num`` (1 to 4) and ``rp_ready`` are a valid and ready pair, all from flops. An entry group moves in each cycle in which both are high. retry keeps a skid register behind ``rp_ready``, and txfrm raises ``rp_ready`` only in a cycle in which it can take a group. Data-store entries come as stored. A broadcast item comes as SBF, two data words and an end entry with byte 0 0xFD. An FCT comes as one entry holding the FCT word with its channel and sequence. txfrm regenerates polarity, EDF and EBF CRC-16 and CRC-8 on every replayed item.

txfrm and bond
--------------

- ``tx_beat_valid``, ``tx_beat_data``, ``tx_beat_k`` and ``tx_beat_mark`` with ``tx_beat_ready`` are a valid and ready pair, all from flops, with stable payload. A beat moves in each cycle in which both are high, and bond keeps a skid register behind ``tx_beat_ready``. ``tx_beat_mark`` asks for a marker beat ahead of this beat. A beat is never all NULL.
- ``bound_req`` is a level from a flop asking for a frame boundary. txfrm finishes the frame in progress, closes its beat with NULL, holds the next frame and raises ``bound_ack`` from a flop, which stays high until ``bound_req`` falls. bond may drop ``bound_req`` before ``bound_ack`` rises, when a failover has switched on a marker beat that fell due first, and txfrm then goes on as before the request.
- A beat with ``tx_beat_mark`` set, or any beat when the periodic marker is due, may wait while a lane of the set has left ACTIVE and the failover set is not chosen yet, because no marker may name the lost lane. After every lane of the set has been lost, every beat waits from the return of the first lane until the failover switch marker has gone out.
- ``lctl_req`` with ``lctl_type`` and ``lctl_mask`` is a level from a flop asking for a lane-set control. ``lctl_sent`` comes from a flop and is high in the cycle after txfrm places the control. bond drops ``lctl_req`` in the cycle after it sees ``lctl_sent``, so txfrm ignores ``lctl_req`` in the cycle after it places one.

bond and lanes
--------------

- TX: ``ln_tx_valid[i]`` with ``ln_tx_num`` (1, 2 or 4), ``ln_tx_data`` and ``ln_tx_k`` come from bond's flops and append words to lane i's TX FIFO in the cycle the lane sees them, word 0 first. There is no ready. ``ln_tx_level`` comes from a lane flop and counts the word pairs written and not yet read by the lane TX side, rounded up, at least the true value, saturating at 15. It reflects a write the lane saw in cycle s from cycle s+1, so bond adds the words in its own output register. The lane FIFO holds 32 words. The level reaches bond about ten core cycles after the lane TX side reads, through the FIFO's pointer synchronizer, so bond sets its queue limit (10 to 26 words) from the drain it measures every 16 cycles, and writes only while twice the level plus the words in flight stays within it. A lane that is not ACTIVE drops every word written to it.
- RX: ``ln_rx_avail`` (0 to 4, saturating) is the number of words at the head of the lane's clock-compensation FIFO, and ``ln_rx_data``, ``ln_rx_k`` and ``ln_rx_err`` (code error per word) are those words, word 0 first, all from lane flops. ``ln_rx_pop`` (0 to 4) comes from a bond flop. The lane consumes the words in the cycle it sees the pop, and the head reflects it from the next cycle. So in every cycle the first ``ln_rx_pop`` words that bond sees at the head are the ones it is popping in that cycle, and bond pops only from the words after them. Only words received while the lane is ACTIVE appear, markers included. ``ln_rx_avail`` is zero in every cycle in which ``ln_state`` is not ACTIVE, and a pop that reaches a lane that has left ACTIVE is ignored.
- ``ln_state`` is the lane state in the core domain, from a lane flop. ``ln_enable``, ``ln_standby_req`` and ``ln_wake_req`` are levels from bond's flops. A two-lane set may be any pair of lanes. ``ln_line_mode`` is the lane's TX line mode, from the lane flop that drives its TX side. A lane whose line mode is STANDBY (5) is committed to standby and never returns to ACTIVE mode, whatever ``ln_standby_req`` does later. bond decodes the mode without registering it and counts such a lane as neither settled nor healthy, so no new set and no marker names it. bond TX also writes no beat or marker to it, even while it is still in the transmit set, because the lane sends STANDBY only once its TX FIFO is empty. ``ln_standby_seen`` comes from the lane flop that holds a received STANDBY as the last lane word. bond counts it per lane while its receive set does not use the lane, and after three cycles treats the lane as committed by the far end in the same way. ``ln_standby_allow`` is a level from a bond flop, high while the link is up for an enabled lane that neither set uses and no change wants, and for a lane of the transmit set that the far end has committed once no healthy lane is left. The lane answers a received STANDBY only while it is high. ``ln_standby_req`` rises once the lane has been settled and then unused and unwanted for 64 cycles, or for 512 cycles when bond has not used, wanted or woken the lane since the link came up or the lane was last in standby or OFF.
- A committed lane stays ACTIVE for 64 cycles after it has both sent STANDBY and had ``ln_standby_seen`` high, so bond can still pop the last words it received, and then goes to STANDBY. It goes to STANDBY at once when signal detect, PHY ready or its recovered clock goes, with or without ``ln_standby_seen``. Neither exit raises the LANE_DOWN event, which the lane raises on every other exit from ACTIVE.

mgmt
----

mgmt counts the ``evt`` pulses of every unit (a bit per event, defined in ``ysl_defs.vh``, each from a flop of the unit that raises it), drives the configuration from its register flops, and holds the registers of the interface specification.

- An APB transfer is a setup cycle and two access cycles. mgmt registers the address, direction, data and strobes in the setup cycle and decodes the registered address in the first access cycle. ``s_apb_pready`` comes from a flop and is low in the first access cycle and high in the second, with ``s_apb_prdata`` and ``s_apb_pslverr`` from flops. A write takes effect at the end of the cycle in which ``s_apb_pready`` is high, and that is the cycle in which a counter clear or an IRQ_STATUS clear meets an event.
- ``irq`` comes from a flop that holds the OR of IRQ_STATUS and IRQ_ENABLE. A status bit is set in the cycle after its event, ``irq`` rises in the cycle after that, and ``irq`` falls two cycles after the write that clears the last enabled bit. ``irq`` and ``s_apb_pready`` are low in every cycle of ``rst_n``.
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

Timing exceptions
-----------------

A unit output that does not come from a flop, or a macro pin that breaks the rule above, is listed here with its reason, its logic depth and its slack in the last ``make synth`` run. ``syn/boundary_exceptions.tsv`` holds the unit outputs for ``make elab``, and has no entry today.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Reason
     - Depth
     - Slack
   * - ``ysl_vcbuf``
     - TX buffer macro outputs into the read result register
     - A read can start at any bank and returns in word order three cycles after vcbuf sees it. Pin flop, macro and capture take all three edges, so the word order is chosen by a 4:1 AND-OR from registered selects of at most 36 loads each, one level more than the 2:1 rule allows.
     - 4:1 AND-OR after the macro
     - +2.512 ns at the slow corner (``make synth`` run 11)
