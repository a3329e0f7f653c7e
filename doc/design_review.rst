Design review
=============

The plan was reviewed twice before design work, against the requirements alone, by reviewers who had no part in it. They worked concrete cases through the plan and reported only faults they could show. Rows BR-1 and LW-1 onwards were found later, by reading the landed RTL and by tests and measurements made against it, and the changes they led to have not had an independent review. The table keeps each fault, its severity, the fix now in the plan and the specification, and the test or run that covers it. A covering entry names a test only where that test exists and passes, unless it says that the test is a listed known failure. ``test-*`` names are unit testbench targets and the link tests are in ``dv/tb/tests.list``, all run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - ANLS compared sequence numbers with ``snc_rx`` that JUDGE writes later. The legal beat [D, D, EDF(9), FCT(10)] judged FCT 10 a gap, and error-free traffic caused NACKs.
     - high
     - ANLS passes CRC verdicts and raw fields. JUDGE alone owns ``snc_rx``, ``p_rx`` and recovering and chains the two items of a beat in wire order.
     - ``test-rxchk`` case ``dr1``; link test ``all_channels_both_ways``
   * - DR-2
     - A NACK flipped ``p_tx`` while a new frame was half sent. RETRY went out inside the frame, the frame closed with the new polarity and a later number, and the receiver saw a gap and dropped the replay as stale, again and again.
     - high
     - The replay starts at a frame boundary. A half-sent new frame finishes with the old polarity and joins the replay, a half-sent replayed frame is cut off, RETRY goes first and the receiver discards an open frame on RETRY.
     - ``test-txfrm`` cases ``dr2`` and ``cut``; link test ``far_dr2_nack_mid_frame``
   * - DR-3
     - The 16-message broadcast receive FIFO could never grant a 64-word token, so broadcast never flowed.
     - high
     - A broadcast token grants 8 messages.
     - ``test-vcbuf`` case ``broadcast``; link test ``all_channels_both_ways`` (broadcast both ways)
   * - DR-4
     - A lane left ACTIVE in mid-frame, its FIFO stopped draining, and bond stalled the framer forever while the switch waited for a frame boundary.
     - high
     - bond never stalls on a lane that has left ACTIVE. It drops that lane's share until the switch.
     - ``test-bond`` four-lane runs (failover from four lanes); link test ``two_lane_loss``
   * - DR-5
     - At low load one lane runs and the others sleep. Losing that lane was taken as link failure, which cut packets.
     - high
     - Both ends keep retry, sequence and credit state, wake a standby lane and replay. Only a wake timeout is link failure.
     - ``test-bond`` four-lane runs (last lane lost while others sleep)
   * - DR-6
     - The throughput budget counted two ACKs per frame and assumed large packets.
     - high
     - An FCT makes an ACK due only after the ACK delay. The measured packet mix is stated and the 64-byte cap documented.
     - link tests ``throughput_two_lanes`` (9.24 and 9.33 Gb/s) and ``throughput_one_lane``
   * - DR-7
     - The 400-cycle error-to-delivery budget had no room for the far end's open frame or for a replayed frame hit again.
     - high
     - Replayed frames are cut off at once, lane FIFOs hold only what avoids underrun, and the budget states the two-loop case (about 385 cycles).
     - link tests ``word_errors`` (274 cycles), ``word_errors_two_lanes`` (209) and ``error_delay`` (333)
   * - DR-8
     - A marker beat counted as the empty beat for clock compensation, but the receiver spends a cycle removing it. With four lanes at 6.25 Gb/s and 200 ppm between core clocks the compensation FIFO overflowed.
     - medium
     - One truly empty beat in every 512 when the beat is the bottleneck. Marker beats do not count.
     - bound assertion in ``dv/sva/ysl_bond_sva.sv`` (no 512 busy cycles in a row), run in every link test; link test ``four_lanes_ppm`` (four lanes at 6.25 Gb/s, core clocks 200 ppm apart, 600,000 saturated cycles with no error counter moving)
   * - DR-9
     - A beat with the end of one channel's frame and the start of another's can put two receive-buffer writes in one bank and stall the receiver.
     - medium
     - The write path never stalls. The second write goes through the bank's read port and the read waits a cycle.
     - ``test-vcbuf`` case ``random`` (about 1,100 two-writes-in-one-bank cycles per run)
   * - DR-10
     - Going from two lanes to one, the first end to sleep saw its partner's FILL, woke on signal detect, and both ends kept the lane awake outside the set.
     - medium
     - A lane sleeps only after it has sent and received STANDBY. Wake is on a rising edge of signal detect, INIT1 or a local request.
     - ``test-lane`` (standby at both ends, wake from one end); link test ``low_load_power``
   * - DR-11
     - At 5% load a single large packet filled its transmit buffer and woke a lane every 70 µs.
     - medium
     - The lane count doubles only after occupancy stays above the high watermark for the up-hold time.
     - link test ``low_load_power`` (one lane awake 99.9% of 500,000 cycles)
   * - DR-12
     - A FULL sent during a long replay reached a receiver that was still behind, looked like a gap, and caused a NACK that discarded the rest of the replay.
     - medium
     - No FULL during a replay, and the FULL timer restarts when the replay ends.
     - ``test-txfrm`` case ``full``; link test ``far_dr12_no_full_in_replay``
   * - DR-13
     - The 1,024-word retry store covers 2.94 µs, which four lanes at 6.25 Gb/s and a 2.5 µs round trip exceed (1,128 words needed).
     - medium
     - None. The requirements fix the store size. The specification states the limit.
     - stated under Limits in the specification. Link test ``long_round_trip_two_lanes`` shows that two lanes already fall short at a 2.5 µs round trip (LW-1)
   * - SR-1
     - A link reset at one end looked like a lane loss to the other end, which kept its old sequence and credit state, so the reset end got no credit and its early items were dropped as duplicates.
     - high
     - INIT words carry a fresh flag from a link reset until the link is up. An end whose link is up and that receives it does its own link reset.
     - link tests ``core_reset_a`` and ``core_reset_b`` (the far end resets on the fresh flag and traffic resumes exactly)
   * - SR-2
     - Rolling back a duplicate frame moved the channel's write pointer back under the first words of the next frame of the same channel, which was then committed without them.
     - high
     - Frame words are written to the receive buffer only after JUDGE has judged the frame. A hold buffer keeps them until then.
     - ``test-rxchk`` case ``review``; link test ``far_sr2_duplicate_then_new``
   * - SR-3
     - One corrupted FILL on a bonded lane enters the lane as an extra word and misaligns the lanes, and no marker was guaranteed to come before the retry.
     - high
     - A marker beat goes before every RETRY and idle frame and at least every 256 beats, and the receiver realigns on any marker out of line.
     - ``test-txfrm`` (marker request on SIF and RETRY beats); ``test-bond`` (markers, realignment); link tests ``fill_corrupt_light``, ``fill_corrupt_saturated``, ``data_into_fill_light`` and ``data_into_fill_saturated`` (one bond break, realignment at the next marker, no link reset, damaged item accepted within 256 core cycles)
   * - BR-1
     - While a lane of the set had left ACTIVE and the transmitter waited for a frame boundary to fail over, its regular markers kept naming that lane. The far end rejects a marker naming a lane it has lost, so no marker could realign the surviving lanes until the boundary came, and a frame boundary held off (a long replay, a stalled frame) kept the far end hunting.
     - high
     - A failover switches at the next frame boundary or with the next marker beat that falls due. A marker that falls due while the set is broken and no healthy set is chosen waits. Every marker names the set the following beats are striped over.
     - ``test-bond`` phase ``failover on a due marker`` (frame boundary never acknowledged, switch within 4,000 cycles); assertions ``marker_names_set_in_use`` and ``marker_names_live_lanes`` in ``dv/sva/ysl_bond_sva.sv``, run in ``test-bond`` and every link test
   * - SR-4
     - After a lost RETRY the receiver repeated a NACK with the old polarity, which the sender ignored, until escalation.
     - high
     - While recovering, any good-CRC item, FULL or SIF with polarity ``p_rx`` clears recovering before it is judged.
     - ``test-rxchk`` case ``lost_retry``; link tests ``far_lost_retry``, ``far_lost_retry_gap``, ``far_case1_receiver``; ``make model`` run ``msgs_polarity``
   * - SR-5
     - A QoS decision made one frame ahead was used after a replay, in a slot that barred its channel.
     - medium
     - The grant is checked against the current slot when the frame starts and dropped if barred.
     - link tests ``qos_schedule`` (no frame in a barred slot) and ``qos_grant_across_replay`` (grants held across 40 replays, 15 of them ending more than 200 cycles into a later slot, no frame against the rule)
   * - LW-1
     - Two lanes at 6.25 Gb/s and a 2.5 µs round trip: retry offered data-store room only while 634 entries were in use, because it kept three maximal frames (390 entries) for items the framer might have started. The sender sent FULL with about 22 items outstanding and carried 6.28 and 6.09 Gb/s.
     - high
     - txfrm reports the items it has started and not yet handed over and the entries they still owe (``st_pend_items``, ``st_pend_data``). retry adds them to its own counts and offers room while a maximal frame and a short one still fit (884 entries). FULL waits until every started item has gone out.
     - Not covered. Link test ``long_round_trip_two_lanes`` now gives 8.43 and 8.46 Gb/s and still fails the 9.2 Gb/s target (listed in ``dv/tb/known_issues.txt``). The store assertions (``a_store_bound``, ``a_room``, ``a_room_data``) hold in every link test and in ``test-retry``
   * - LW-2
     - All channels saturated on two lanes: two FCTs in a row cannot share a beat, so the first went out with three NULL words, and the limit of three items started and not reported stalled the source in about 10% of cycles. ``throughput_two_lanes`` gave 9.09 to 9.47 Gb/s depending on the seed.
     - medium
     - After an FCT, a frame that can start goes before the next FCT while at most two tokens wait. Up to six items may be started and not reported, since retry now counts them.
     - link test ``throughput_two_lanes``, seeds 21, 5, 7, 11 and 31 (9.33 to 9.34 Gb/s each way)
   * - LW-3
     - A planned switch from one lane to two with 16 words of skew, the edge of the stated range: the marker that adds a lane went out while the old lane still had up to 26 words queued, so the far end saw more skew than it covers, broke the bond and sent a NACK on a clean line.
     - medium
     - A marker beat that adds lanes waits until the queues of the lanes it goes on are empty, so a switch up sees only the line skew.
     - link tests ``skew_edge`` and ``skew_edge_four_lanes``
   * - LW-4
     - A link reset requested 1 to 18 cycles after a packet's TLAST beat was taken made the channel discard the next packet, which was taken after the link was up again and never sent (data loss).
     - high
     - A read issued just before the link reset can still return the packet's end. The discard decision follows that read, so nothing is discarded when the packet has already ended.
     - link test ``link_reset_after_tlast``
   * - LW-5
     - One data frame beyond credit raised the receive-overrun event once per refused cycle, so ``FLOW_ERR`` counted 2 for one flow-control error.
     - low
     - The event is raised once per run of refused cycles.
     - link test ``far_link_reset_flow_error``
   * - LW-6
     - APB accesses at offsets that are not word aligned reached the aligned register without PSLVERR, so a write to 0x005 requested a link reset.
     - medium
     - Unaligned offsets are unmapped: PSLVERR, read data zero, nothing written.
     - link test ``registers_unaligned``; ``test-mgmt``
   * - LW-7
     - ``ysl_qos`` and ``ysl_mgmt`` had no unit tests and no bound checkers. Their new tests found a one-cycle window after a schedule write in which a barred channel could be granted, a stale grant held behind the gated compare clock, and ``irq`` one cycle late after a W1C.
     - medium
     - Grants are checked against the schedule registers in the cycle of use, the compare stage stays clocked while a grant is held, and ``irq`` follows the status and enable flops directly.
     - ``test-qos``, ``test-mgmt``, bound checkers ``dv/sva/ysl_qos_sva.sv`` and ``dv/sva/ysl_mgmt_sva.sv`` in the unit tests and every link test; mutants M12, M13, M29 and M30 killed
   * - LW-8
     - The clock-disabled figure counted only the flops behind gates, and seven gates' ``FLOPS`` parameters differed from the flops they drive by 1 to 16.
     - low
     - ``make elab`` fails when a gate's ``FLOPS`` differs from the flops Yosys finds on its gated clock. Storage and pipeline flops on free-running clocks count as never disabled, and the control state left out is listed in the specification with its size.
     - ``make elab`` (``elab-gates``); link test ``low_load_power`` (95.2% clock-disabled)
   * - LW-9
     - The one ``link_reset`` flop drove about 1,400 loads across every unit, which led the worst setup path of every unit in ``make synth`` run 5.
     - medium
     - Every unit registers its own copy, split again where one copy would drive more than about 100 flops. No port accepts or presents a transfer while the logic behind it is in reset.
     - bound checker ``dv/sva/ysl_reset_sva.sv`` in every link test; ``make synth`` run 7 fanout report
   * - LW-10
     - A link reset requested in the cycle both ends first show LINK_UP: the far end, still sending INIT3 with the fresh flag, reaches an end whose link is already up, which takes it as a new fresh start and resets again. The two ends reset each other without end.
     - high
     - INIT words carry a one-bit link-reset generation and its echo. An end that is up starts a new link reset only for a fresh INIT word whose generation differs from the one it remembered at link up, so the trailing INIT words of a reset it has answered change nothing.
     - link tests ``link_reset_after_up``, ``link_reset_sweep_a``, ``link_reset_sweep_b`` and ``link_reset_sweep_both`` (seeds 1 to 3)
   * - LW-11
     - A lane lost under traffic: each end sends its NACK before its failover marker, the NACK reaches the far receiver while it discards words to realign, and is lost. Both directions then wait for the ACK timeout, about 2,300 core cycles without a delivery.
     - medium
     - bond pulses ``tx_set_change`` when its transmitter sends the marker beat of a new lane set, and rxchk makes a NACK of a receiver still recovering due again then, so it goes out behind the marker. The specification states the bound from the loss to the first replayed frame delivered, built from its parts (407 cycles against 1,000).
     - link tests ``lane_rx_reset_mid_traffic``, ``lane_tx_reset_mid_traffic``, ``lane_lost_mid_frame`` and the other lane-loss tests, which check the bound (``RECOVERY`` lines)
   * - LW-12
     - With every sink stopped after traffic, a channel let its sender put up to 518 data words into an empty 512-word receive buffer. vcbuf returned space to the token count when words moved from the RAM into the output ring, so up to ten words waiting in the ring and the output register were granted again once the untokened remainder came within ten words of a token. No data was lost, because the RAM itself never overflowed.
     - high
     - Space is returned when a word leaves on ``m_axis``. A link reset sets the count to the buffer size less the words in the RAM, the ring and the output register. The interface specification (Credit) now says that words in the output stage count against free space.
     - link test ``stress_random`` seeds 1 and 2 (credit probe within 449 to 512). The bound assertion in ``ysl_vcbuf_sva`` (granted plus held words at most 512 per channel) fails on the old RTL in ``stress_random`` seed 3
   * - LW-13
     - Four lanes, skew 8: a lane is lost while one end waits for its lanes to settle in an up change. The partner's LFAIL names the set still in use, so the waiting end ignored it, switched up alone when the lane came back, and the two transmitters stayed on different sets with neither asking again.
     - medium
     - An LFAIL received while a planned change waits for its lanes drops the change, as the specification says of any LFAIL, and the end that wants more lanes sends a new LREQ after its hold-off.
     - ``test-bond`` seed 3
   * - LW-14
     - LANE_EN of a lane in use is cleared at one end. The far end has asked that lane for standby and sends STANDBY, and then the near end turns the lane off. The far lane took the loss of signal as standby without having received STANDBY, so LANE_DOWN did not count it, and its policy woke it every wake timeout and left it in WAKE.
     - medium
     - A loss of signal counts as standby only after STANDBY was received, which the lane keeps through the loss of the word stream. Any other loss is a lane loss, counted once, and the lane waits in ALIGN.
     - link tests ``lane_enable_two_lanes`` and ``lane_enable_four_lanes``; lane checker assertions on standby and LANE_DOWN
   * - LW-15
     - Every lane of a four-lane set is reset at one end and the lanes come back one core cycle apart. bond chose a one-lane failover set when the first lane returned, then sent a plain restart marker naming the old set once all four were back, and switched later, so the line checker lost the lane alignment.
     - medium
     - After the whole set is lost, bond holds every beat and restarts with a failover switch to the largest healthy set, with LFAIL, even when every lane is back together.
     - link test ``stress_random`` seed 6; bond assertions on the restart marker
   * - LW-16
     - Ten times the specified error rate on one lane (``error_delay_heavy``): a corrupted lane marker makes the far receiver drop words until the next marker, among them the NACK of an end that is itself recovering. The far end is recovering too and sends nothing more, so the link waits for its 2,048-cycle ACK timeout, and frames are accepted 2,102 and 2,369 cycles after their error. The other long cases (502 to 727 cycles) are replays hit again by new errors.
     - medium
     - Not fixed. The specification states how a lost NACK is recovered. Repeating the NACK behind every marker beat of this end's transmitter would remove the wait (tried in a copy, worst 800 cycles), and needs a change of the ``tx_set_change`` rule and of ``far_lost_nack``.
     - link test ``error_delay_heavy``, a listed known failure
   * - LW-17
     - rxchk alone through the clock tree and repair: the DEMUX input FIFO entry gates waited for the word decode (-0.938 ns), the ANLS item order drove 88 loads, and the hold buffer's release step 90 and 74.
     - medium
     - The input FIFO entry is written for any beat that finds room. UNFRM registers the item order in one copy per ANLS item register, and the row-select rotation runs on its own copy of the release step. UNFRM is split into the word walk and the item assembly.
     - ``make synth YSL_TOP=ysl_rxchk`` (setup +1.113 ns, hold +0.195 ns, largest fanout 38); ``test-rxchk`` outputs identical to the old RTL; ``a_order_copies_agree``, ``a_step_copy_agrees``
   * - LW-18
     - Two lanes at 6.25 Gb/s over a 2.5 µs round trip carry 8.14 and 8.15 Gb/s. An entry is held for the 333-cycle ACK loop, full rate needs about 1,040 entries held, and a frame is admitted only while at most 884 of 1,024 are in use or owed. Cutting frames to the store room reached 8.75 and 8.82 Gb/s, but its one-entry-a-word case delivered corrupted packets after replays in ``stress_random`` seeds 1 and 7, and at two entries a word the gain was 8.33 and 8.61 Gb/s.
     - medium
     - Not fixed. The specification gives the ACK loop stage by stage (Limits). The loop would have to be about 16 cycles shorter for full rate.
     - link test ``long_round_trip_two_lanes``, a listed known failure
   * - LW-19
     - A control word (ACK, NACK, FULL, a lane-set control or RETRY) leads a beat while the four head entries of txfrm's word queue are data words that each end a packet, such as the last word of a 9-byte packet followed by packets of 2, 3 and 1 bytes. The fourth word sits at position 7, and its EOP slot, summed in three bits, wrapped to slot 0 and replaced the control. The EOP was covered by the frame CRC and stored for replay, so the far end ended the packet after the wrong word and every later packet of the channel was shifted, the control was lost, and the retry store took an entry that no frame owed.
     - high
     - The EOP slot is summed in four bits, so an EOP beyond slot 3 stays out of the beat and its word waits for the next beat (``ysl_txfrm_pack``).
     - link test ``stress_random`` seed 10; txfrm checker property ``control_in_slot_zero``, which fails on the old RTL in the cycle of the bad beat. No unit test forces the beat.
   * - LW-20
     - ``make synth`` run 9, after the clock tree: hold repair put about 3.5 ns of delay cells on every AXI4-Stream input, and the inputs that went through the beat decode of ``ysl_vcbuf_txin`` into staging entries, ``held_reg`` and the staging clock-gate enables then missed setup (83 endpoints, worst -1.191 ns).
     - high
     - vcbuf takes every channel input straight into an ingress register and decodes the registered beat a cycle later. While ``s_axis_tready`` is high the beat it cannot yet see counts as two words, so no beat is lost and the staging ring is never overrun.
     - ``ysl_vcbuf_txin_sva``; ``make test-vcbuf``; link tests ``random_backpressure``, ``tkeep_tuser``, ``core_reset_a``, ``core_reset_b``, ``throughput_two_lanes`` and ``low_load_power``; ``make synth`` runs 10 and 11, in which no failing setup path starts at an ``s_axis`` input.
   * - LW-21
     - With ``cg_test_en`` high from power-up (``clock_gates_forced_open``), the flops of qos behind clock gates load in every cycle, because their gate enable is their only load condition, so the reservation credits change without a grant and the link never comes up.
     - low
     - Not fixed. The specification now states that ``cg_test_en`` is for scan only and must be low in operation, so the test drives an input the specification forbids.
     - link test ``clock_gates_forced_open``, a listed known failure
   * - LW-22
     - Lane 0 is cut for good at both ends and the link fails over to lane 1. A link reset then (local, from the far end, or at power-up with lane 0 dead) leaves both transmitters forced to the lowest enabled lane and both receivers loaded with it, so the link waits for lane 0 without end. With ``LANE_CFG`` 0x201E written after ``rst_n`` the receive set stays on lane 0, which is off, and the ACK timeouts escalate to a link reset.
     - high
     - While the link is down each transmitter takes the lowest enabled lane that is ACTIVE (another lane only once it has been ACTIVE for 64 cycles) and follows lane health and ``LANE_EN``. Each receiver starts on the lane the same rule gives at its own end and realigns on the far end's first marker if that names another lane (specification, Lane-set changes).
     - link tests ``link_reset_lane0_cut``, ``link_reset_at_b_lane0_cut``, ``power_up_lane0_cut``, ``lane_cfg_before_link_up``, ``lane_cfg_before_far_power_up`` and ``lane0_disabled_after_link_reset``, each failing on the old RTL; ``test-bond`` first-set phases
   * - LW-23
     - One lane marker damaged on a lane of a two- or four-lane set. The lanes whose markers agree hold them for up to 510 core cycles waiting for a partner marker that never comes, their clock-compensation FIFOs overflow and drop the replay's marker beat, and a second NACK and replay follow (2,285 to 2,380 cycles to the lost item).
     - medium
     - A held marker is given up once 24 words have been dropped on a lane it waits for, or after 100 core cycles, which still covers 16 words of skew at 1 Gb/s. A hunting receiver drops ordinary words in both of its cycles, so a held lane catches up with the line.
     - link tests ``marker_count_flip_two_lanes``, ``marker_count_flip_four_lanes``, ``marker_count_flip_two_lanes_6g25``, ``marker_code_error_two_lanes`` and ``marker_code_error_four_lanes`` (one NACK, the lost item within 400 cycles), each failing on the old RTL; ``test-bond`` damaged-marker phases. A raised count on a quiet line can still cost a second break (README, known issues).
   * - LW-24
     - The qos checker ``credit_within_limit`` compared a take in the cycle the limit copy loads a lowered ``CREDIT_LIMIT`` with the new limit, while the frame's credits were legally clamped to the old one, and stopped the simulation.
     - low (testbench)
     - The bound after a take is the largest limit copy of the last five samples. The other checkers that compare against a registered copy were searched for the same lag, and none had it.
     - link test ``qos_limit_lowered_at_take``, failing with the old checker
   * - LW-25
     - The six clocks were asynchronous groups, so no path between two of them was timed, although the FIFO rows, the Gray pointers, the flush flags and the TX mode word hold their rules only within the synchronizer latency or one destination period. The recovered clocks were timed at the nominal period, and setup was checked only at the slow corner and hold only at the fast one.
     - medium
     - Every crossing has a data-path bound with its reason in ``syn/constraints.sdc`` and any unbounded crossing fails ``make synth``. The recovered clocks are timed 100 ppm fast. Setup and hold are reported and checked at both corners.
     - ``make synth`` (``crossings.txt`` and the four slack reports)
   * - LW-26
     - After a link reset, the discard of the rest of cut transmit packets drained only the lowest cut channel until its packet end had been read. With two channels cut and the lower one's source paused in mid-packet, the higher channel kept ``s_axis_tready`` low and 734 to 839 of its beats were still at its source 3,100 cycles after the write of ``CTRL.LINK_RST``.
     - high
     - A cut packet whose ``tlast`` beat has not been taken by c+17 is dropped at the channel input, and its held words are skipped by count, in every such channel at once. ``s_axis_tready`` is high from c+27 until that ``tlast`` beat is taken (specification, Link reset). Only a cut packet already held whole is drained through reads.
     - ``test-vcbuf`` case ``cut_paused`` (TREADY last low in c+20); link test ``link_reset_discard_paused_source`` seeds 1 to 3
   * - LW-27
     - INIT words carry no CRC. A single undetected byte error set the fresh flag in an INIT2 word of a waking lane, after the lane had seen INIT words without it, so the lane took the word for a new link reset of the far end, and both ends reset and cut packets (``stress_random`` seed 9 after the LW-26 change moved its timing).
     - high
     - A lane takes a new link reset of the far end only from two new INIT words in a row (specification, Link reset). A corrupted late fresh INIT word can still make a lane take the far end as up early. That case is listed as a known issue.
     - link test ``init_fresh_flag_corrupted``; ``stress_random`` seed 9
   * - LW-28
     - LANE_CFG 0x2023 written before the far end is up. The far end sends STANDBY on lane 1, this end sends STANDBY for three cycles and then its lane-count policy wants lane 1 and withdraws the request. The far end has now sent and received STANDBY and powers lane 1 down, and this end counts a lane loss (``LANE_DOWN[1]``, ``IRQ_STATUS.LANE_DOWN``) and may name lane 1 in a marker beat that the far end rejects.
     - medium
     - A lane that has started sending STANDBY is committed: it keeps sending STANDBY and goes to standby once it has received STANDBY, and a set that wants it wakes it afterwards. A lane answers a received STANDBY only while neither set of its end uses or wants it. An end takes a lane as committed by the far end after three cycles of STANDBY and then names it in no new set, drops a planned change that wants it, or switches its transmitter off it with LFAIL (specification, Lanes).
     - link test ``standby_answered_then_withdrawn`` seeds 20, 40 and 41, failing on the old RTL; ``test-lane`` standby cases; ``test-bond`` far-commitment cases. The switch off a transmit set that already uses the lane has no directed test.
   * - LW-29
     - One lane at 5 Gb/s with one byte flagged in each of 19 consecutive recovered-clock cycles counts 14 code errors, and ``ERR_THRESHOLD`` + 1 consecutive errors do not take the lane out, because the count was taken per cycle of extracted words and the two words of a cycle straddle two PHY cycles.
     - medium
     - The count is taken once per PHY cycle with any byte flagged.
     - link tests ``code_error_burst`` and ``code_error_burst_threshold``, failing on the old RTL; ``test-lane`` code-error case
   * - LW-30
     - A word corrupted into a control word with K flags 0001 but an unknown K symbol, received after a far-end link reset had been answered, made the lane take the far end as up, so the next late fresh INIT word started a second link reset at each end (``stress_random`` seed 3 after the LW-28 change moved its timing).
     - medium
     - Only a valid data word or a control word with a known K symbol shows the far end as up. A corrupted K28.5 that reads as another known K symbol still can, and is listed with the late fresh INIT words in the known issues.
     - ``stress_random`` seed 3
   * - LW-31
     - With LANE_EN 0x1 at A and 0x3 at B, A writes LANE_CFG 0x4012 while the link is up on lane 0, and B commits the new lane 1 to standby as it comes up. A answers, lane 1 sleeps and nothing wakes it, because the wake target of a lost or released set was chosen once, on entry, from the lanes asleep at that moment. Lane 0 turns off at ``WAKE_TIMEOUT`` and the link fails a ``WAKE_TIMEOUT`` later.
     - high
     - The target follows the lowest enabled lane in standby for as long as no woken lane is on its way, and a lane of the transmit set that the far end has committed answers its STANDBY once no other healthy lane is left. bond TX gives a lane committed to standby no more beats, so its STANDBY answer can go out.
     - link tests ``far_commit_one_lane``, ``far_commit_two_lanes``, ``far_commit_only_lane``; ``test-bond`` far-commitment phases and run 5:4:5
   * - LW-32
     - Lanes that come up at the two ends more than 64 cycles apart, by more than a one-way delay, after power-up or a far link reset, make the ends take different first lanes. Each receiver follows the other end's marker, so each end sends on one lane and receives on the other, and neither lane can sleep.
     - medium
     - Two transmit sets out of line for 256 cycles are brought together: the end with the smaller set, or with the larger mask for sets of one size, moves onto the far end's lanes with a plain marker switch. A lane this end has not used since link-up waits 512 cycles instead of 64 before its standby vote, so the far end's first marker on it arrives first.
     - link tests ``first_lanes_differ_6g25``, ``first_lanes_differ_power_up``, ``first_lanes_differ_four_lanes``, ``first_lanes_differ_far_reset``; ``test-bond`` phases for the vote wait and for first sets taken apart
   * - LW-33
     - A lane that has sent STANDBY loses its signal when the far end answers with 0 to 2 STANDBY words and powers down at once. The last words are still in the receive path when the recovered clock stops, so the lane counts a loss in ``LANE_DOWN`` and goes to ALIGN, and its INIT1 words wake the far lane again.
     - medium
     - A lane that has both sent and received STANDBY sends it for 64 more cycles before it powers down, and a lane that has sent STANDBY and then loses its signal goes to standby without a count.
     - link tests ``standby_short_answer``, ``standby_answer_lost``, ``lane_loss_before_standby``; ``test-lane`` committed-loss and flush cases
   * - LW-34
     - A code error on the EDF, a data word or an ACK inside a data frame, or an EOP whose valid-byte count is 0, discards the frame and sends a NACK, but no counter moves.
     - low
     - The first invalid word of a frame counts the frame once in ``CRC_ERR``.
     - link tests ``far_code_error_edf``, ``far_code_error_data``, ``far_code_error_ack_in_frame``, ``far_eop_count_invalid``, ``far_two_invalid_words_in_frame``, ``far_code_error_outside_frame``; ``test-rxchk`` damage cases
   * - LW-35
     - After lane 3 of four was lost and recovered, a planned change back to four lanes was dropped whenever lane 3 went to standby, because the far-commitment count of the lane outlives its line mode by two cycles. Lanes 2 and 3 then slept in turn and the four-lane set was never reached (``lane_rx_reset_mid_traffic_a`` seed 100 after the STANDBY flush moved its timing).
     - medium
     - A planned change is dropped only for a target lane that the far end has committed and this end has not answered.
     - link test ``lane_rx_reset_mid_traffic_a`` seed 100; ``test-bond`` committed-target phase
   * - LW-36
     - Two lanes at 6.25 Gb/s with 16 words of skew: the early lane's clock-compensation FIFO runs at 24 to 28 of its 32 words, so a break, a hunt or a held marker that stops the lane for a few cycles overflows it. The dropped words leave only an error flag on the next word, which bond takes for a code error, and the set goes on out of order without a break.
     - medium
     - None yet. A deeper FIFO or an overflow reported as a lane loss would mend it, and is left for a change of the lane unit. Listed in the known issues.
     - ``test-bond`` run 3:4:8, a listed known failure
   * - LW-37
     - A clears ``LANE_EN`` bit 0 with the link on lanes 0 and 1 at a 2 µs round trip. B switches off lane 0 and commits it 64 cycles later, before A's turn-off reaches it, so the lane goes to standby without a count. B's policy, which wants two lanes, can then name lane 0 in a change up, wake it and wait in WAKE without signal until the change is dropped, again and again, although lanes 2 and 3 sleep at both ends. Found by review of the changed rules.
     - medium
     - None yet. A lane that went to standby by a loss of signal without a received STANDBY should be kept out of new sets and wake targets until its signal detect rises. Listed in the known issues.
     - none
   * - LW-38
     - A lane commits to standby while the far transmit set still uses it, and its own PHY ready drops briefly. It goes to standby with no count, the far lane counts a loss and sends INIT1 from ALIGN, and the far signal never drops, so no rising edge of signal detect wakes this end's lane. Found by review of the changed rules.
     - medium
     - None yet. A lane in standby could also wake when signal detect stays high well beyond a round trip and the 64-cycle flush. Listed in the known issues.
     - none
   * - LW-39
     - A frame damaged on its EDF and closed by the next SDF, or an SDF hit by a code error followed by its data words, has counts the specification does not state, so a model from the specification and the RTL may disagree on ``FRAMING_ERR``. Found by review of the changed rules.
     - low
     - None yet. The counts are to be stated in the Receive check. Listed in the known issues.
     - none

Registered unit boundaries
--------------------------

This change puts a flop on every unit output, every reset path and every configuration input, to close the 96 MHz core clock (Timing rules, Resets and the interface sections of the unit contracts). We worked the cases below by hand through the changed contracts, cycle by cycle, from the requirements and the interface specification, without the unit RTL. Nothing was simulated, and no covering test has yet run on RTL that follows the change. Cycles are counted as in the contracts.

These cases came through without a fault:

- A qos grant returns within six cycles of a take, and a 64-word frame takes about 20 cycles on two lanes at 6.25 Gb/s, so the grant does not limit the saturated link. Its 1.4% margin (9.33 Gb/s against 9.2) is about one word slot per frame and is used up by one idle line cycle in three to four frames. The four-cycle TX buffer read costs no such cycle only if txfrm's word queue holds about 29 words (16 in flight and 13 of line drain). The contracts do not give that depth, so we could not check it.
- ``fct_sent`` against ``fct_req`` and ``bc_tx_pop`` against ``bc_tx_valid`` neither lose nor repeat a token or a message, and a frame still costs one ACK and one FCT.
- As written, the registered ``ln_rx_pop`` lets bond take 4 words from a lane in any two cycles (2.0 words a cycle). One lane at 6.25 Gb/s needs 1.63, and each of four lanes at 6.25 Gb/s needs 1.0, where the empty beat in 512 (1,953 ppm) still covers core clocks 200 ppm apart. RB-4 shows why the lane cannot keep that contract.
- One skid register in bond is enough for ``tx_beat``, because bond stalls on its own state and its ready is only one cycle late.
- The reset copies of one domain agree in every cycle, and no port moves a transfer while the logic behind it is held in reset, at assertion or at release. A core reset that meets a link reset ends it, and nothing of it outlasts the release.
- An ACK that retry takes between the replay decision and the ``p_tx`` toggle is checked against the polarity the far end used before it saw RETRY, so no feedback is lost. A repeated NACK taken then costs one more RETRY.
- A NACK made due again by ``tx_set_change`` in the cycle of a retirement repeats a NACK that already went out after the marker beat, so dropping it costs nothing.
- The ACK loop grows by 2 to 4 cycles, which lowers the known store limit at a 2.5 µs round trip (8.43 and 8.46 Gb/s) by about 1%.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RB-1
     - A replay streams at four entries a cycle and txfrm holds ``rp_ready`` low for two cycles (t and t+1) because bond has stalled. retry starts each store read on the ``rp_ready`` it sees, and the data reaches its output flop three cycles later (address flop, macro, output flop, the same path as the TX buffer read that returns at s+3). In t one group waits at the output and two are in flight, and the contract gives retry one skid register, so the group that arrives at the end of t+1 has no place. txfrm regenerates the CRC-16 of a replayed frame, so a frame that lost four entries is accepted short at the far end. If retry instead starts a read only when it has a free place for it, the replay is capped at two groups in three cycles (2.67 words a cycle), below the 3.26 words a cycle of two lanes at 6.25 Gb/s.
     - high
     - retry puts a FIFO of four groups (the read latency plus one) behind ``rp_ready`` and starts a store read only while every read in flight has a free entry. The contract states the depth.
     - to be written (``test-retry`` with ``rp_ready`` low for one to three cycles during a full-rate replay, checking every entry once and in order)
   * - RB-2
     - A NACK arrives during a full-rate replay, and txfrm decides the restart at once in cycle d, inside a replayed frame, with RETRY in its beat. Its ``rp_ready`` for d was set in d-1, so a group of the old replay moves in d. retry sees ``rp_start`` only in d+1 and can first change its output and skid registers at the end of d+1, so txfrm can take another old group in d+1. The contract does not say that these groups are dropped, and txfrm can send the middle of an old replayed frame or an item beyond s+1 right after RETRY. The far end takes it as a framing error or a gap and sends a NACK, which again meets a replay in progress, and the loop can go on until ``RETRY_LIMIT`` forces a link reset. The end of a replay has the same gap, because ``rp_active`` may fall while the last group waits in the skid register, and a new item started then goes out ahead of it.
     - high
     - txfrm drops a group that moves in its decision cycle and holds ``rp_ready`` low in the cycle after. retry empties its output and skid registers in the cycle it sees ``rp_start``, so its first group after that is item s+1. ``rp_active`` falls only in the cycle after the last group of the replay has moved.
     - to be written (``test-txfrm`` and ``test-retry`` with a NACK during a full-rate replay, and a replay that ends while ``rp_ready`` is low)
   * - RB-3
     - An APB access is set up in the first cycle after ``rst_n`` rises (r1). ``ysl_top`` samples ``rst_n`` high only at the end of r1, so the reset input of mgmt is low in r1 and its copies are low in r1 and r1+1. Any reset flop that could record the setup is cleared at the end of r1, and mgmt then sees an access phase with no setup. With the contract's sequence it never raises ``s_apb_pready`` and the bus waits without end. If it takes r1+1 as a setup instead, the access completes a cycle late. The specification says that such an access is taken and completes after its one wait state, and the requirements ask for this test.
     - high
     - mgmt takes ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata`` and ``pstrb`` every cycle into input registers without reset, and its access state and ``s_apb_pready`` are reset by its reset input alone. The setup of r1 is then decoded in r1+1, ``s_apb_pready`` is high in r1+2 with reset values read, and a write lands at the end of r1+2 because the copies are high by then.
     - to be written (a read and a write set up in the first cycle after ``rst_n`` rises, in ``test-mgmt`` and at the top level)
   * - RB-4
     - bond pops from a flop in cycle t, and the lane must show the words after the popped ones from t+1. The next head (four words of 37 bits) is then a five-way choice made by ``ln_rx_pop``, about 740 mux inputs on a select that comes from a flop in another unit, where the timing rules allow about 64. If the lane registers the pop to copy it, the head moves a cycle later, bond must skip popped words for two cycles, and the four-word head lets a lane give 4 words in 3 cycles (128 Mwords/s). One lane at 6.25 Gb/s brings 156.25 Mwords/s, so the clock-compensation FIFO overflows with one or two lanes at 6.25 Gb/s.
     - high
     - bond sends ``ln_rx_pop`` as about 12 replicated flop copies per lane, none driving more than 64 mux inputs, and the contract says so. The other fix is a head of eight words (``ln_rx_avail`` up to 8), which leaves bond 8 words in 3 cycles when the lane registers the pop.
     - to be written (``test-lane`` with a pop in every cycle and the lane at 6.25 Gb/s)
   * - RB-5
     - txfrm places ACK(``rx_pol``, ``rx_seq``) in cycle t with ``snc_rx`` at 9, and JUDGE accepts frame 10 in the same cycle, so ``rx_seq`` is 10 from t+1. rxchk sees ``ack_sent`` in t+1, a cycle after the reason. With the rule of the old contract, in which only a reason in the cycle of ``ack_sent`` keeps ``ack_due`` high, ``ack_due`` falls in t+2 and frame 10 waits for the next reason. If the link then goes quiet, the sender replays frame 10 after ``ACK_TIMEOUT`` (2,048 cycles) and counts an ACK timeout.
     - medium
     - ``ack_due`` stays high after ``ack_sent`` when ``rx_pol`` or ``rx_seq`` differs from its value in the cycle before ``ack_sent``, which covers every reason that arrived after the ACK was built.
     - to be written (``test-rxchk`` with a frame accepted in the cycle an ACK is placed and no traffic after it)
   * - RB-6
     - ``nack_pol`` and ``nack_seq`` must stay stable while ``nack_due`` is high, and ``nack_due`` falls in the cycle after rxchk sees ``nack_sent``, so a NACK placed in t holds the request until t+2. A NACK that becomes due in t or t+1 has no place. For example, the receiver is recovering after a lost RETRY and ``NACK_TIMEOUT`` repeats NACK(0, 20), which txfrm places in t. In t+1 the first good replayed item with polarity ``p_rx`` arrives with sequence 22, so recovering clears and the gap makes a fresh NACK(1, 20) due. It is dropped, nothing more is sent, and the frame waits for the next timeout, about 2,048 cycles against the 400-cycle bound. The old contract had a window of one cycle, this one has two.
     - medium
     - rxchk holds a NACK that becomes due while ``nack_due`` waits for its retirement and raises it in the cycle after ``nack_due`` falls, so ``nack_due`` is low for one cycle between two NACKs.
     - to be written (``test-rxchk`` with a new error in the cycle of a NACK placement and in the cycle after)
   * - RB-7
     - txfrm starts a data frame on channel 3 in cycle t, the last cycle of a slot, and the next slot bars channel 3. qos looks one cycle ahead, so its grant for t+1 is already low or names channel 5. ``grant_take`` reaches qos in t+1 with no channel, and the contract does not hold ``grant_chan`` for that cycle, so qos charges the reservation credits and the round robin to channel 5, or to nothing, while channel 3 sent the frame. The same happens whenever the decision changes in cycle t. Shares and order then drift from the rule that the TLM follows.
     - medium
     - A take in t+1 applies to the grant qos showed in t. qos keeps the channel of each cycle's grant in a flop for that update, or txfrm returns the channel with ``grant_take``.
     - to be written (``test-qos`` with a take in the last cycle of a slot that bars the channel, and with a take in a cycle where the decision changes)
   * - RB-8
     - We counted the stages the change adds to the recovery loop. The NACK and the replayed frame each pass the new output register of bond (+2). retry starts the replay a cycle after txfrm's decision (+1). On one lane a four-word beat is popped at most every other cycle (+1 at each end). Where the far end's frame in progress is bound by the TX buffer read, it ends up to 2 cycles later. That is 3 to 7 cycles per loop, so the two-loop case of the budget, near 385 cycles, becomes 391 to 399 of the 400 allowed, and the measured worst of 332 (``error_delay``) can reach 346. The contracts do not restate the budget.
     - medium
     - Restate the budget stage by stage. Take back the replay start: while ``rp_req`` is high, retry reads the first group from ``acked`` + 1 and holds it at its output, reading again if an ACK moves ``acked``, so the group is ready when ``rp_start`` arrives (about 2 cycles a loop).
     - link tests ``error_delay`` and ``word_errors_two_lanes`` measure the delay. Neither has run on RTL with the change.
   * - RB-9
     - A ``SCHED_LO`` write that bars channel 3 in the current slot completes in cycle w. mgmt holds the value from w+1 and the qos copy from w+2, and ``grant_valid``, a flop computed from the copy, reflects it from w+3. txfrm can still start a frame on channel 3 in w+1 and w+2, a cycle later than the two cycles the timing rules give. The specification says a frame never starts in a slot that bars its channel and gives no lag, the requirements ask for exact schedule compliance, and the grant check in the cycle of use that LW-7 added no longer holds. A ``SLOT_LEN`` write moves the slot edges two cycles later than a model that applies it at once. ``LANE_EN`` and the thresholds act two cycles later with no fault we could show.
     - medium
     - The specification states that a write reaches the link logic two cycles after the access completes and a grant three cycles after. The TLM and ``test-qos`` apply writes with that lag, and the LW-7 check moves with it.
     - to be written (``test-qos`` and ``qos_schedule`` with a schedule write that bars the granted channel, and a ``SLOT_LEN`` write)
   * - RB-10
     - ``rst_n`` falls in cycle r0. The flop in ``ysl_top`` is low from r0+1 and the port flops it resets are inactive from r0+2, so ``s_axis_tready``, ``s_bc_tready``, ``s_apb_pready``, ``m_axis_tvalid``, ``m_bc_tvalid`` and ``irq`` keep their values for the first two cycles of the reset, and ``phy_tx_data`` is not zero for the first two lane clocks of ``tx_lane_rst_n``. The specification says these are low or zero while the reset is low and that ``rst_n`` acts on every unit without lag, and AXI4-Stream asks for TVALID low during reset. No transfer reaches logic in reset, because the copies fall only in r0+2.
     - low
     - Reset the port flops while either the reset port or the unit's reset input is low, which makes them inactive from r0+1 and releases them with the copies. Otherwise write the two-cycle lag into the specification and the reset checker.
     - to be written (each reset alone, with the listed ports checked in every cycle of the reset)
   * - RB-11
     - An event reaches mgmt in cycle e, its IRQ_STATUS bit is set in e+1 and ``irq`` now rises in e+2, and a W1C that completes in cycle w lowers ``irq`` in w+2. The specification says ``irq`` is high while an enabled status bit is set. LW-7 made ``irq`` follow the status and enable flops directly, and the change reverses that.
     - low
     - State the one-cycle lag of ``irq`` in the specification (Registers) and in the mgmt checker.
     - to be written
   * - RB-12
     - ``lctl_type`` and ``lctl_mask`` have no stability rule. bond holds LREQ(0011), txfrm places it in cycle t, and in t lane 1 leaves ACTIVE, so bond replaces the request with LFAIL(0001) and keeps ``lctl_req`` high. bond sees ``lctl_sent`` in t+1 and drops the request in t+2, so LFAIL is never sent and the far end learns of the loss only from its own lane (the INIT1 rule).
     - low
     - bond keeps ``lctl_type`` and ``lctl_mask`` stable while ``lctl_req`` is high and until it has seen ``lctl_sent``, and raises a replacement after the request has been low for a cycle.
     - to be written (``test-bond`` with a lane loss in the cycle an LREQ is placed)

Where each finding stands in the RTL of this change follows. The link figures are from ``make test-link`` on the merged units.

- RB-1: fixed. retry reads the store into a FIFO of four groups and starts a read only while the reads in flight have a free entry, behind an output register and a skid register. No test holds ``rp_ready`` low through a full-rate replay yet.
- RB-2: partly fixed. retry drops its output when a restart is requested, and groups after ``rp_start`` belong to the new replay. txfrm's side (a group that moves in its decision cycle) has not been checked against the RTL. ``far_replay_restarts`` passes through 122 restarts, 69 of them cut short by the next NACK, but does not force the decision cycle.
- RB-3: fixed. mgmt holds an access set up while its domain is in reset and completes it in cycle r+3, as the specification now states (``test-mgmt`` reset_access; ``core_reset_a``, ``core_reset_b``, and ``core_reset_edges_a`` and ``_b`` with setups in cycles a-1, a, a+1, a+4, r-1 and r).
- RB-4: open for timing. bond drives ``ln_rx_pop`` from flops and the lane takes per-word copies of its offset, but the synthesis fanout report still shows 176 to 209 loads on each pop bit. The throughput tests pass (``throughput_one_lane``, ``four_lanes_ppm``).
- RB-5: fixed. A reason judged in the cycle an ACK is placed keeps the ACK due (``far_ack_after_last_frame``, worst ACK 33 cycles after the last frame).
- RB-6: open. ``far_second_nack_reason`` fails: a good item of the new polarity judged nine cycles before a repeated NACK reaches the far end ends the recovery with a gap, and no NACK follows for over 1,000 cycles (a listed known failure).
- RB-7: fixed. qos charges a take to the channel it granted in the cycle before ``grant_take`` (``test-qos``, ``qos_shares``, ``qos_schedule``).
- RB-8: measured. ``error_delay`` stays within the 400-cycle bound (see the README for the figure).
- RB-9: fixed in the specification. A schedule or priority write governs frames that start four or more cycles after its access completes. ``qos_schedule_write`` writes the schedule under traffic and finds no frame in a barred slot, within the 100-cycle line tolerance of ``qos_schedule``, so the four-cycle distance itself is checked only in ``test-qos``.
- RB-10: fixed in the specification and the testbench. Every domain is in reset from the second cycle after its port falls to the first cycle after it rises again, and the link testbench checks the ports over exactly that window.
- RB-11: fixed in the specification (Registers), ``test-mgmt`` and ``irq_after_writes`` (``irq`` moves in exactly cycle w+2).
- RB-12: open. No test forces a lane loss in the cycle an LREQ is placed.
