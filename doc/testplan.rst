Yonne-SLC test plan
===================

We verify the block at the ports of ``ysl_top``, with two instances back to back through a C++ PHY and cable model, or with one instance against a scripted far end that speaks the word protocol with any timing. The tests and the reference model are written from the interface specification and the unit contracts. Bound SystemVerilog checkers watch the unit interfaces in every link test and in the unit testbenches. SymbiYosys and the Murphi models cover what simulation reaches least easily.

Checks in every link test
-------------------------

Some checks run in every link test, whatever the test sets out to do, and the table refers to them by name.

- The reference model (``dv/tb/tlm.cpp``) takes every AXI and broadcast transfer at both ends and checks that each channel delivers exactly the packets it took, in order, with their bytes, TKEEP and TUSER. A link reset lets it accept cut or lost packets until both ends have restarted, and never a reordered or duplicated one. It also checks at every new data frame on the line that the words sent on the channel stay within the tokens received (the credit bound).
- The line checkers (``dv/tb/line_check.cpp``) decode each direction at the sending PHY. They check CRC-16 and CRC-8, the frame grammar, the beat rules, the marker interval and the marker before each RETRY and idle frame, the sequence and polarity of every item, the replay window, and that no new item leaves more than 63 unacknowledged.
- The harness checks the AXI handshakes (TVALID and payload held until TREADY), that no port takes or offers a transfer while the logic behind it is in reset (``s_axis_tready``, ``s_bc_tready``, ``s_apb_pready``, ``m_axis_tvalid``, ``m_bc_tvalid`` and ``irq`` from the third edge after ``rst_n`` falls to the second edge after it rises), and that ``phy_tx_data`` and ``phy_tx_k`` are zero over the same window of ``tx_lane_rst_n``. It stops a run at a cycle watchdog and at a delivery stall.
- Every bound checker in ``dv/sva`` is compiled into the link testbench, so an assertion that fails in any link test fails that test. The one exception is the first two edges of each clock after power-up. The reset reaches the flops behind the reset copies only on the third edge, so a checker that fires before then judges random state. Those messages are counted apart and their number is printed with the summary.

Link tests are in ``dv/tb/tests.list`` and run with ``make test-link``. The unit targets (``test-retry``, ``test-rxchk``, ``test-txfrm``, ``test-vcbuf``, ``test-qos``, ``test-mgmt``, ``test-lane``, ``test-bond``, ``test-async-fifo``, ``test-lib-crc``) run with ``make test``. ``make formal`` and ``make model`` run outside CI. A test that fails today is listed with its reason in ``dv/tb/known_issues.txt`` and named in the last column.

Cover points
------------

Only four cover points exist, all in the bound checkers: ``cover_two_items``, ``cover_replay_cut`` and ``cover_full_block`` in ``ysl_txfrm_sva.sv`` and ``c_hold_deep`` in ``ysl_rxchk_sva.sv``. Elsewhere a case is shown to be reached by the test itself, which fails when its case does not occur (for example "the case was not reached" in the damaged-word tests, or at least one step of ``far_case2_ack_in_replayed_frame`` freeing the frame in replay). The table calls that a reach check. A row with neither has no cover point, which is a gap for the coverage target.

Plan
----

.. list-table::
   :header-rows: 1
   :widths: 14 34 26 12 14

   * - Item
     - Tests
     - Assertions
     - Cover points
     - Open
   * - FE-1 Eight AXI4-Stream channels each way: TLAST, TKEEP on the last beat, TUSER error end, bad TKEEP
     - ``smoke_one_channel``, ``all_channels_both_ways``, ``random_backpressure``, ``short_packets``, ``tkeep_tuser`` (BAD_TKEEP counter and IRQ bit), ``channel_sink_stalled``; model and harness checks in every link test; ``test-vcbuf``
     - ``ysl_vcbuf_sva``: output beat held while waiting, TKEEP 0xFF before the last beat, TUSER only with TLAST
     - none
     -
   * - FE-2 Broadcast port each way, 16 messages each side, never dropped
     - ``all_channels_both_ways``, ``broadcast_sink_stalled`` (32 held, none dropped, ``s_bc_tready`` low), ``far_smoke``; ``test-vcbuf`` cases ``broadcast`` and ``bc_depth``
     - ``ysl_vcbuf_sva``: ``bc_tx_valid`` only with the link up, broadcast overrun event against its model
     - none
     -
   * - FE-3 APB4 registers: map, reset values, one wait state, PSTRB, PPROT ignored, PSLVERR on unmapped and unaligned offsets, read-only writes ignored
     - ``registers``, ``registers_unaligned``, ``registers_status_reset``; ``test-mgmt`` cases ``read_write``, ``read_only``, ``unmapped``, ``reset_values``, ``first_write``
     - ``ysl_mgmt_sva``: ``pready_only_in_access``, ``pslverr_only_with_pready``, ``one_wait_state_first``, ``one_wait_state_second``, ``access_follows_setup``, ``request_stable_in_transfer``
     - none
     -
   * - FE-4 Interrupt, W1C status, saturating counters that clear on write
     - ``registers``, ``far_irq_w1c_meets_event``, ``counter_saturation``, ``tkeep_tuser``; ``test-mgmt`` cases ``irq``, ``counters``, ``saturation``
     - none beyond FE-3
     - reach check in ``far_irq_w1c_meets_event``
     -
   * - FE-5 Word codes, CRC-16/CCITT and CRC-8, sequence and polarity fields
     - line checkers in every link test; CRC check values at testbench start; ``test-lib-crc``
     - ``ysl_txfrm_sva``: ``beat_one_crc8_word``, ``beat_one_frame_end``, ``beat_not_empty``
     - none
     -
   * - FE-6 Go-back-N retry: NACK, RETRY, replay, ACK timeout, FULL, cumulative ACKs
     - ``word_errors``, ``dense_word_errors``, ``error_delay``, ``control_damaged_in_frame`` (an ACK with a bad CRC-8 inside a frame is ignored and costs no replay), ``far_lost_nack``, ``far_lost_retry``, ``far_lost_retry_gap``, ``far_ack_timeout``, ``far_nack_in_replay``, ``far_case1_receiver``, ``far_case1_sender``, ``far_case2_ack_in_replayed_frame``, ``far_case3_ack_at_frame_end``, ``far_two_crc8_one_beat``; ``test-retry``, ``test-rxchk``, ``test-txfrm``; ``make formal`` (retry, bounded depth 9); ``make model``
     - ``ysl_retry_sva`` (all 25); ``ysl_txfrm_sva``: ``replay_start_requested``, ``replay_taken_while_active``, ``no_new_item_in_replay``, ``ack_only_when_due``, ``nack_only_when_due``; ``ysl_rxchk_sva``: ``a_nack_stable``, ``a_nack_falls_after_sent``, ``a_fb_pulse_known``
     - ``cover_replay_cut``, ``cover_full_block``, ``cover_two_items``; reach checks in ``far_case2_ack_in_replayed_frame`` and ``far_case3_ack_at_frame_end``
     -
   * - FE-7 Credit: 64-word data tokens, 8-message broadcast tokens, all free space granted after link init, FCTs sequenced
     - credit bound in every link test; ``far_smoke`` (66 FCTs at link init), ``far_duplicate_fct``, ``channel_sink_stalled``, ``broadcast_sink_stalled``, ``link_reset_software`` (8 and 2 tokens after a quiet link reset), ``stress_random`` (credit probe after the drain)
     - ``ysl_vcbuf_sva``: far-end credit and given credit never negative, ``tx_ready`` only within credit, granted plus held words within 512, FCT requests only with the link up, overrun events against their models; ``ysl_txfrm_sva``: ``token_requested_lowest``
     - none
     -
   * - FE-8 QoS: priority, reservation credit, 64-slot schedule, round robin, flow-control gating
     - ``qos_shares``, ``qos_priority_shares``, ``qos_schedule``, ``qos_saturated_credit_barred``, ``qos_grant_across_replay``; ``test-qos`` cases ``priority``, ``round_robin``, ``shares``, ``shares_prio``, ``schedule``, ``sched_write``, ``slot_len_one``, ``flow_gating``
     - ``ysl_qos_sva`` (all six); ``ysl_txfrm_sva``: ``grant_take_needs_grant``, ``frame_start_is_granted``, ``frame_start_length``
     - reach check in ``qos_grant_across_replay`` (at least five grants held across a slot change)
     -
   * - FE-9 Lanes: word alignment from any byte offset, init, FILL deletion, clock compensation, code-error counts, ERR_THRESHOLD
     - every link test (random alignment offset per lane), ``clock_offsets``, ``slow_line``, ``four_lanes_ppm``, ``word_errors`` (LANE_CODE_ERR), ``lane_errors_failover``; ``test-lane``, ``test-async-fifo``
     - ``ysl_lane_sva`` (all 18); ``ysl_async_fifo_sva`` (all 15)
     - none
     - The lane init timeout of 4,096 cycles is not driven by any test (gap).
   * - FE-10 Bonding: striping, markers, deskew up to 16 words, the empty beat in every 512
     - ``two_lane_traffic``, ``throughput_two_lanes``, ``four_lanes_3g125``, ``four_lanes_ppm``, ``skew_edge``, ``skew_edge_four_lanes``; ``test-bond``; ``make formal`` (two-lane deskew, bounded depth 13)
     - ``ysl_bond_sva``: ``marker_form``, ``marker_interval``, ``empty_beat_interval``, ``masks_legal``, ``beat_stable``, ``rx_pop_within_avail``; ``ysl_bond_order_sva``: ``order_kept``, ``break_has_cause``
     - none
     -
   * - FE-11 Planned lane-set changes, two-ended, at a frame boundary
     - ``skew_edge``, ``skew_edge_four_lanes`` (down and up again with no error counted), ``low_load_power``, ``lane_enable_two_lanes``, ``lane_enable_four_lanes``; ``test-bond``
     - ``ysl_bond_sva``: ``mark_request_honoured``, ``marker_names_set_in_use``; ``ysl_txfrm_sva``: ``bound_ack_follows_request``, ``bound_ack_holds``, ``lane_control_requested``
     - none
     -
   * - FE-12 LANE_EN cleared under traffic at one end: that end switches to the largest set of its enabled lanes and sends LFAIL, the far end follows, no replay or break, the lane OFF at the clearing end and unused until its bit is set, LANE_DOWN once at each end
     - ``lane_enable_two_lanes``, ``lane_enable_four_lanes`` (each lane in turn, cleared at A and B by turns)
     - ``ysl_lane_sva``: ``off_when_disabled``, ``powerdown_when_disabled``
     - none
     - Both tests are listed known failures.
   * - FE-13 Failover when a lane leaves ACTIVE, LFAIL, never stalling on a lost lane
     - ``two_lane_loss``, ``lane_cut_one_way``, ``lane_loss_both_ways``, ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``, ``lane_lost_mid_frame``, ``lane_errors_failover``, ``stress_random``
     - ``ysl_bond_sva``: ``marker_names_live_lanes``, ``link_falls_for_cause``, ``hold_needs_link``; ``ysl_lane_sva``: ``down_event_leaves_active``
     - none
     -
   * - FE-14 Recovery after a lane loss: first replayed frame delivered within 1,000 core cycles at a 1 µs round trip
     - ``lane_lost_mid_frame``, ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``, ``lane_lost_in_lane_change``, ``last_lane_lost_others_standby`` (timed from the wake), ``lane_rx_reset_mid_traffic``, ``lane_tx_reset_mid_traffic``; each prints a RECOVERY line per direction
     - none
     - reach check: a test that makes the loss hit frames in flight fails when no replayed frame is measured
     - The last ``make test-link`` measured 223 to 518 cycles after a loss or a lane reset, and 290 and 480 cycles after the wake in ``last_lane_lost_others_standby``. The other six tests are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - FE-15 Last active lane lost while the others sleep: wake, switch, replay, no link reset; link failure only after WAKE_TIMEOUT
     - ``last_lane_lost_others_standby``, ``link_reset_wake_timeout``; ``test-bond`` four-lane runs
     - ``ysl_lane_sva``: ``standby_from_active``, ``powerdown_in_standby``
     - none
     -
   * - FE-16 Idle frames: one after the last item, then one per IDLE_INTERVAL, never streamed
     - ``far_idle_frames``, ``link_idle_power``, ``counter_saturation``; line checker (interval and marker) in every link test; ``test-txfrm`` case ``idle``
     - none
     - none
     -
   * - FE-17 Lane-count policy: watermarks, hold times, LANES_MIN and LANES_MAX, standby and wake
     - ``low_load_power``, ``link_idle_power``, ``stress_random`` (random limits); ``test-mgmt`` cases ``power_hold``, ``power_limits``; ``test-lane``
     - ``ysl_lane_sva``: ``standby_from_active``, ``powerdown_in_standby``
     - none
     -
   * - FE-18 Escalation and link reset: software request, NACK limit in a window, replays without progress, flow-control error, wake timeout, fresh INIT, ESC_EN
     - ``link_reset_register``, ``link_reset_software``, ``link_reset_nack_limit``, ``link_reset_wake_timeout``, ``far_link_reset_no_progress``, ``far_link_reset_no_progress_nack``, ``far_link_reset_flow_error``, ``escalation_disabled``, ``far_escalation_disabled``, ``core_reset_a``, ``core_reset_b``; ``test-mgmt`` cases ``esc_soft``, ``esc_nack``, ``esc_retry``, ``esc_flow``, ``esc_other``
     - ``ysl_mgmt_sva``: ``reset_not_longer``, ``reset_not_shorter``, ``cause_starts_reset``, ``reset_only_from_cause``, ``fresh_through_reset``; ``ysl_reset_sva``: ``copies_agree``, ``copies_follow_mgmt``, ``lanes_quiet_in_link_reset``, ``no_received_beat_in_link_reset``, ``no_receive_write_in_link_reset``; ``ysl_rxchk_sva``: ``a_quiet_after_link_reset``
     - none
     -
   * - FE-19 What a link reset keeps and drops: cut packet with TLAST and TUSER, rest of a half-sent packet discarded, unsent packets kept
     - ``link_reset_after_tlast``, ``link_reset_tx_discard``, ``link_reset_keeps_unsent``, ``link_reset_software``; ``test-vcbuf`` case ``link_reset``
     - as FE-18
     - none
     -
   * - FE-20 A link reset request in any cycle around link up: one link reset at each end, link up again, exact delivery after
     - ``link_reset_sweep_a``, ``link_reset_sweep_b``, ``link_reset_sweep_both`` (seeds 1 to 3 cover offsets -5 to 40 from the cycle both ends first show LINK_UP), ``link_reset_after_up``
     - as FE-18
     - none
     - ``link_reset_sweep_a`` and ``link_reset_sweep_b`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - FE-21 Receive check at four words a beat, one shared CRC-8 checker, hold buffer
     - every link test; ``test-rxchk`` cases ``stream64``, ``short_frames``, ``random``, ``random_clean``, ``random_short``, ``random_loose``, ``overflow``
     - ``ysl_rxchk_sva``: ``a_rxw_from_slot0``, ``a_rxw_two_channels``, ``a_hold_no_overflow``, ``a_hold_write_count``, ``a_verdict_follows_frame``, ``a_descriptors_bounded``, ``a_x_copy_current``, ``a_y_copy_current``
     - ``c_hold_deep``
     -
   * - FE-22 Retry store sized for a 2.5 µs round trip
     - ``long_round_trip``, ``long_round_trip_two_lanes``
     - ``ysl_retry_sva``: ``a_store_bound``, ``a_room``, ``a_room_data``
     - none
     - ``long_round_trip_two_lanes`` is a listed known failure (8.14 and 8.15 Gb/s against 9.2).
   * - FE-23 ``cg_test_en`` forces every clock gate open
     - none
     - none
     - none
     - Gap: no test drives ``cg_test_en`` high.
   * - TG-1 Payload of at least 9.2 Gb/s each way, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip
     - ``throughput_two_lanes`` seeds 21, 5, 7, 11, 31
     - none
     - none
     -
   * - TG-2 One corrupted word per 20,000 per lane: 80% of that payload, and every damaged frame delivered within 400 core cycles
     - ``word_errors_two_lanes``, ``error_delay``, ``word_errors``; ``error_delay_heavy`` at ten times the rate
     - none
     - reach check: no corrupted word fails ``word_errors``
     - ``error_delay_heavy`` is a listed known failure (beyond the specified rate).
   * - TG-3 5% load: one lane out of standby for 90% of 500,000 cycles, 70% of storage and pipeline flop-cycles clock-disabled
     - ``low_load_power``; ``make elab`` checks each gate's ``FLOPS``
     - none
     - none
     -
   * - TG-4 Schedule compliance exact, reservation shares within 2% over 10,000 frames
     - ``qos_schedule``, ``qos_saturated_credit_barred``, ``qos_grant_across_replay`` (every frame judged by the model), ``qos_shares``, ``qos_priority_shares``
     - ``ysl_qos_sva``: ``grant_in_open_slot``, ``credit_within_limit``
     - none
     -
   * - CC-1 A NACK arriving while ACKed frames are being deleted
     - ``far_nack_while_freeing``; ``test-retry`` case ``nack_free``; ``make model``
     - ``ysl_retry_sva``: ``a_free_covered``, ``a_free_in_range``, ``a_replay_order``
     - none
     -
   * - CC-2 An ACK and a NACK in one beat
     - ``far_ack_nack_one_beat``, ``far_nack_ack_one_beat``; ``test-retry`` case ``beat_orders``; ``test-rxchk`` case ``ack_nack_beat``
     - ``ysl_retry_sva``: ``a_ack_taken_pol``, ``a_nack_taken_pol``, ``a_replay_cause``
     - none
     -
   * - CC-3 A lane lost during a lane-count change
     - ``lane_lost_in_lane_change``, ``lane_change_loss_points`` seeds 1 and 2 (four points of the handshake, up and down, two and four lanes)
     - ``ysl_bond_sva``: ``marker_names_live_lanes``, ``masks_legal``
     - reach check in ``lane_change_loss_points`` (each cut point must occur)
     - ``lane_lost_in_lane_change`` and ``lane_change_loss_points`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - CC-4 FULL while the far end's credit is exhausted
     - ``far_full_credit_tx``, ``far_full_credit_rx``, ``far_dr12_no_full_in_replay``; ``test-txfrm`` case ``full``; ``test-rxchk`` case ``full``
     - ``ysl_retry_sva``: ``a_window``, ``a_room``
     - none
     -
   * - CC-5 A saturated reservation credit while the schedule bars the top-priority channel
     - ``qos_saturated_credit_barred``; ``test-qos`` case ``barred_top``
     - ``ysl_qos_sva``: ``credit_within_limit``, ``grant_in_open_slot``
     - none
     -
   * - IN-1 Each channel delivers exactly the packets sent, in order, through word errors, lane losses and lane-count changes
     - model in every link test; ``word_errors``, ``dense_word_errors``, the lane-loss tests of FE-13, ``lane_lost_in_lane_change``, ``lane_change_loss_points``, ``stress_random`` seeds 1 to 10
     - ``ysl_bond_order_sva``: ``order_kept``; ``ysl_retry_sva``: ``a_replay_order``, ``a_items_in_order``
     - none
     - ``stress_random`` is a listed known failure on every seed, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - IN-2 No receive buffer takes words beyond the credit it granted
     - credit bound in every link test; ``channel_sink_stalled``, ``far_link_reset_flow_error``, ``stress_random`` (credit probe)
     - ``ysl_vcbuf_sva``: granted plus held words within 512 per channel, overrun event against its model
     - none
     -
   * - IN-3 The retry store frees only frames covered by a valid ACK and holds at most 63 unacknowledged sequence numbers
     - line checker window bound in every link test; ``far_full_credit_tx``, ``far_stale_ack``; ``test-retry`` case ``window``; ``make formal`` (retry); ``make model``
     - ``ysl_retry_sva``: ``a_free_covered``, ``a_free_in_range``, ``a_window``, ``a_outstanding``, ``a_store_bound``; ``ysl_retry_formal_sva`` (all 12)
     - none
     - ``make formal`` fails (bounded depth 9, the unbounded task does not finish).
   * - IN-4 A stale ACK or frame from before a retry, caught by polarity, changes nothing
     - ``far_stale_ack``, ``far_stale_frame``; ``test-retry`` case ``stale``; ``make model`` run ``msgs_polarity``
     - ``ysl_retry_sva``: ``a_ack_taken_pol``, ``a_nack_taken_pol``; ``ysl_retry_formal_sva``: ``a_formal_wrong_polarity``
     - none
     -
   * - RS-1 ``rst_n`` of A alone in mid-traffic, with AXI beats and an APB read in the first cycle after it
     - ``core_reset_a`` (a read held through the reset and one set up in the first cycle after it, every source offering a beat); ``registers`` and ``registers_status_reset`` (both ends, no traffic); harness reset-port window
     - ``ysl_reset_sva``: ``ports_quiet_in_core_reset``; ``ysl_mgmt_sva``: ``no_pready_in_reset``; ``ysl_vcbuf_sva``: ports quiet in reset
     - none
     -
   * - RS-2 ``rst_n`` of B alone in mid-traffic, with AXI beats and an APB read in the first cycle after it
     - ``core_reset_b``, ``core_reset_both``; harness reset-port window
     - as RS-1
     - none
     -
   * - RS-3 ``tx_lane_rst_n`` alone in mid-traffic, with AXI beats and an APB read in the first core cycle after it
     - ``lane_tx_reset_mid_traffic`` (B, two lanes, saturated), ``lane_tx_reset_a``, ``lane_tx_reset_b``, ``registers`` (APB during and after); harness zero check of ``phy_tx_data`` and ``phy_tx_k``
     - ``ysl_lane_sva``: ``tx_zero_in_reset``; ``ysl_async_fifo_sva``: ``wr_ready_in_reset``, ``rd_valid_in_reset``, ``wr_zero_in_flush``, ``rd_zero_in_flush``
     - none
     - ``lane_tx_reset_mid_traffic``, ``lane_tx_reset_a`` and ``lane_tx_reset_b`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - RS-4 Each ``rx_lane_rst_n[i]`` alone in mid-traffic, with AXI beats and an APB read in the first core cycle after it
     - ``lane_rx_reset_mid_traffic`` (B, four lanes, lanes 3, 2, 1 and 0 in turn), ``lane_rx_reset_a``, ``lane_rx_reset_b``, ``registers`` (lane 0 at B)
     - ``ysl_lane_sva``: ``rx_nothing_in_reset``, ``rx_only_when_active``; ``ysl_async_fifo_sva`` as RS-3
     - none
     - ``lane_rx_reset_mid_traffic``, ``lane_rx_reset_a``, ``lane_rx_reset_b`` and ``registers`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - DR-1 JUDGE alone owns the receive state and chains two items of a beat
     - ``all_channels_both_ways``; ``test-rxchk`` case ``dr1``
     - none
     - ``cover_two_items``
     -
   * - DR-2 Replay starts at a frame boundary, a half-sent new frame joins it, a replayed frame is cut off
     - ``far_dr2_nack_mid_frame``; ``test-txfrm`` cases ``dr2`` and ``cut``; ``test-retry`` case ``dr2``
     - ``ysl_txfrm_sva``: ``replay_start_requested``, ``no_new_item_in_replay``
     - ``cover_replay_cut``
     -
   * - DR-3 Broadcast tokens grant 8 messages
     - ``all_channels_both_ways``, ``far_smoke``, ``broadcast_sink_stalled``; ``test-vcbuf`` case ``broadcast``
     - as FE-2
     - none
     -
   * - DR-4 bond never stalls on a lane that has left ACTIVE
     - ``two_lane_loss``, ``lane_lost_mid_frame``; ``test-bond`` four-lane runs
     - none
     - none
     -
   * - DR-5 Losing the last active lane while others sleep is not link failure
     - ``last_lane_lost_others_standby``; ``test-bond`` four-lane runs
     - as FE-15
     - none
     -
   * - DR-6 One ACK per frame, the measured packet mix
     - ``throughput_two_lanes``, ``throughput_one_lane``
     - none
     - none
     -
   * - DR-7 Error to delivery within 400 cycles, two-loop case
     - ``word_errors``, ``word_errors_two_lanes``, ``error_delay``
     - none
     - none
     -
   * - DR-8 One truly empty beat in every 512
     - ``four_lanes_ppm``
     - ``ysl_bond_sva``: ``empty_beat_interval``
     - none
     -
   * - DR-9 The receive write path never stalls on a bank conflict
     - ``test-vcbuf`` case ``random``; every link test
     - ``ysl_rxchk_sva``: ``a_rxw_two_channels``
     - none
     -
   * - DR-10 A lane sleeps only after STANDBY both ways
     - ``low_load_power``; ``test-lane``
     - ``ysl_lane_sva``: ``standby_from_active``
     - none
     -
   * - DR-11 The lane count doubles only after the up-hold time
     - ``low_load_power``; ``test-mgmt`` case ``power_hold``
     - none
     - none
     -
   * - DR-12 No FULL during a replay
     - ``far_dr12_no_full_in_replay``; ``test-txfrm`` case ``full``
     - none
     - none
     -
   * - DR-13 The store limits fast four-lane rates at a 2.5 µs round trip
     - ``long_round_trip_two_lanes``
     - as FE-22
     - none
     - Listed known failure.
   * - SR-1 The fresh flag makes the far end reset its link state
     - ``core_reset_a``, ``core_reset_b``, ``link_reset_sweep_a``, ``link_reset_sweep_b``
     - ``ysl_mgmt_sva``: ``fresh_through_reset``
     - none
     - ``link_reset_sweep_a`` and ``link_reset_sweep_b`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - SR-2 Frame words reach the receive buffer only once judged
     - ``far_sr2_duplicate_then_new``; ``test-rxchk`` case ``review``
     - ``ysl_rxchk_sva``: ``a_hold_no_overflow``, ``a_hold_write_count``
     - ``c_hold_deep``
     -
   * - SR-3 A marker before every RETRY and idle frame, realignment on any marker out of line
     - ``fill_corrupt_light``, ``fill_corrupt_saturated``, ``data_into_fill_light``, ``data_into_fill_saturated``; line checker marker checks
     - ``ysl_bond_sva``: ``mark_request_honoured``, ``marker_interval``
     - reach checks in the four damaged-word tests
     -
   * - SR-4 Recovering clears on the first good item of the new polarity
     - ``far_lost_retry``, ``far_lost_retry_gap``, ``far_case1_receiver``; ``test-rxchk`` case ``lost_retry``; ``make model`` run ``msgs_polarity``
     - none
     - none
     -
   * - SR-5 A QoS grant is checked against the slot when the frame starts
     - ``qos_schedule``, ``qos_grant_across_replay``
     - ``ysl_qos_sva``: ``grant_in_open_slot``
     - reach check in ``qos_grant_across_replay``
     -
   * - BR-1 Failover on the next due marker, markers never name a lost lane
     - ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``; ``test-bond`` phase ``failover on a due marker``
     - ``ysl_bond_sva``: ``marker_names_set_in_use``, ``marker_names_live_lanes``
     - none
     -
   * - LW-1 Data-store room counts the items txfrm has started
     - ``long_round_trip_two_lanes``; ``test-retry``
     - ``ysl_retry_sva``: ``a_room``, ``a_room_data``, ``a_store_bound``; ``ysl_txfrm_sva``: ``reports_were_started``, ``owed_only_by_started``, ``writes_were_owed``
     - none
     - Listed known failure (throughput at 2.5 µs).
   * - LW-2 A frame goes between FCTs while at most two wait
     - ``throughput_two_lanes`` (five seeds)
     - none
     - none
     -
   * - LW-3 A marker that adds lanes waits for empty queues
     - ``skew_edge``, ``skew_edge_four_lanes``
     - none
     - none
     -
   * - LW-4 No packet discarded after a link reset just after TLAST
     - ``link_reset_after_tlast``
     - none
     - none
     -
   * - LW-5 One FLOW_ERR per flow-control error
     - ``far_link_reset_flow_error``
     - ``ysl_vcbuf_sva``: overrun event against its model
     - none
     -
   * - LW-6 Unaligned APB offsets are unmapped
     - ``registers_unaligned``; ``test-mgmt``
     - none
     - none
     -
   * - LW-7 QoS and mgmt unit tests and checkers
     - ``test-qos``, ``test-mgmt``
     - ``ysl_qos_sva``, ``ysl_mgmt_sva``
     - none
     -
   * - LW-8 Gate ``FLOPS`` checked, free-running storage counted
     - ``make elab``; ``low_load_power``
     - none
     - none
     -
   * - LW-9 Registered link-reset copies, ports quiet while the logic is in reset
     - harness reset-port window in every link test; ``core_reset_a``, ``core_reset_b``
     - ``ysl_reset_sva`` (all six)
     - none
     -
   * - LW-10 A link reset requested as both ends come up makes them reset each other
     - ``link_reset_sweep_a``, ``link_reset_sweep_b``, ``link_reset_sweep_both``, ``link_reset_after_up``
     - ``ysl_mgmt_sva``: ``cause_starts_reset``, ``reset_only_from_cause``
     - none
     - ``link_reset_sweep_a`` and ``link_reset_sweep_b`` are listed known failures, because each run fails only on ``rx_pop_within_avail`` (see Gaps).
   * - LW-11 A NACK lost while the far receiver realigns leaves both directions waiting for the ACK timeout
     - the FE-14 tests
     - none
     - none
     - As FE-14.
   * - LW-12 Receive space returns when a word leaves on ``m_axis``
     - ``stress_random`` seeds 1 and 2 (credit probe), ``channel_sink_stalled``
     - ``ysl_vcbuf_sva``: granted plus held words within 512 per channel
     - none
     -

Gaps
----

- The lane checker's ``rx_pop_within_avail`` in ``dv/sva/ysl_lane_sva.sv`` asserts ``rx_pop <= rx_avail`` in every cycle, also in the cycle a lane leaves ACTIVE, when ``rx_avail`` is already zero and a pop from bond may still arrive, which the bond and lane contract allows. Every run with a lane loss, a lane reset or a link reset fails on it alone, so 38 runs are listed known failures for this reason only. A local build with the assertion limited to ACTIVE cycles passed the five of them we ran (``registers`` 17, ``link_reset_after_tlast`` 73, ``stress_random`` 2, ``lane_rx_reset_mid_traffic`` 70, ``lane_lost_mid_frame`` 90).
- No test drives ``cg_test_en`` (FE-23), and none holds a lane in init past the 4,096-cycle timeout (FE-9).
- Most rows have no cover point. The coverage target needs cover points for them, at least for the corner cases and the reset rows.
- LANE_EN is cleared at one end at a time. Clearing the same bit at both ends together, clearing every bit of the set, and the ``WAKE_TIMEOUT`` turn-off of a lane still in use are not tested.
- The recovery bound is not timed in ``lane_change_loss_points``, whose line watch takes the same hook as the recovery probe.
