Yonne-SLC test plan
===================

We verify the block at the ports of ``ysl_top``, with two instances back to back through a C++ PHY and cable model, or with one instance against a scripted far end that speaks the word protocol with any timing. The tests and the reference model are written from the interface specification and the unit contracts. Bound SystemVerilog checkers watch the unit interfaces in every link test and in the unit testbenches, and bound cover checkers record the cases the plan asks to see. SymbiYosys and the Murphi models cover what simulation reaches least easily.

Checks in every link test
-------------------------

Some checks run in every link test, whatever the test sets out to do, and the table refers to them by name.

- The reference model (``dv/tb/tlm.cpp``) takes every AXI and broadcast transfer at both ends and checks that each channel delivers exactly the packets it took, in order, with their bytes, TKEEP and TUSER. A link reset lets it accept cut or lost packets until both ends have restarted, and never a reordered or duplicated one. It also checks at every new data frame on the line that the words sent on the channel stay within the tokens received (the credit bound).
- The line checkers (``dv/tb/line_check.cpp``) decode each direction at the sending PHY. They check CRC-16 and CRC-8, the frame grammar, the beat rules, the marker interval and the marker before each RETRY and idle frame, the sequence and polarity of every item, the replay window, and that no new item leaves more than 63 unacknowledged.
- The harness checks the AXI handshakes (TVALID and payload held until TREADY), that no port takes or offers a transfer while the logic behind it is in reset (``s_axis_tready``, ``s_bc_tready``, ``s_apb_pready``, ``m_axis_tvalid``, ``m_bc_tvalid`` and ``irq``), and that ``phy_tx_data`` and ``phy_tx_k`` are zero while the lane TX domain is in reset. It stops a run at a cycle watchdog and at a delivery stall.
- Every bound checker in ``dv/sva`` is compiled into the link testbench, so an assertion that fails in any link test fails that test. The one exception is the first two edges of each clock after power-up, before the reset has reached the flops behind the reset copies. Those messages are counted apart and their number is printed with the summary.

Link tests are in ``dv/tb/tests.list`` and run with ``make test-link``. The unit targets (``test-retry``, ``test-rxchk``, ``test-txfrm``, ``test-vcbuf``, ``test-qos``, ``test-mgmt``, ``test-lane``, ``test-bond``, ``test-async-fifo``, ``test-lib-crc``) run with ``make test``. ``make formal`` and ``make coverage`` run in CI beside them, and ``make model`` outside it. A test that fails today is listed with its reason in ``dv/tb/known_issues.txt`` and named in the last column of the plan.

Coverage
--------

``make coverage`` builds the link testbench a second time with Verilator line, branch and user coverage, runs link tests on it, runs the unit tests of retry, rxchk and vcbuf on coverage builds of their own testbenches, merges the data files with ``verilator_coverage`` and reports with ``dv/cov/report.py``. It fails when the design falls below 90% of its lines or of its branches, when a cover point of ``dv/cov/cover_points.txt`` is never hit, when an exclusion of ``dv/cov/exclusions.tsv`` matches no point, and when a run writes no coverage data. A run that fails its own checks still counts, because ``make test`` judges it.

- A line is counted as hit only when every coverage block that holds it ran. Branches are Verilator's branch points. Both are taken from ``rtl/`` alone, per unit by file name, and the checkers and the testbenches do not count.
- Every exclusion names its lines and its reason. Today they are the constant functions that build parity matrices at elaboration, and the CRC-16 functions of ``ysl_crc.vh`` that its one includer never calls.
- A coverage run costs three to five times the CPU time of the same run in ``make test-link``, so the link runs are those of ``dv/tb/tests.list`` less two groups named in ``mk/coverage.mk``: the long measurement runs and ``stress_random`` seeds 2 to 10, and the runs of 10 s or more that added no line, branch or cover point to the others in a run over the rest of the list.
- The qos, mgmt and txfrm unit testbenches are C++ programs that write no coverage data, and the lane and bond testbenches are left out for their build time.
- Toggle coverage is not in the CI figures. With toggle points the link tests ran about six times slower (``smoke_one_channel`` 36 s against 6 s under the same load). ``make coverage COV_TOGGLE=1`` adds them in a build folder of its own and reports them per unit with no threshold. It has not been run to its end.

The cover points are SVA cover properties in the cover checkers ``dv/sva/ysl_cover_*.sv``, bound from ``dv/sva/bind_cover.sv``, plus three points in the unit checkers. They sample on the falling edge of ``clk``, so each sample holds the values of one core cycle. The points on the ports of ``ysl_top`` are registered on that edge and counted on the next, because the harness drives the ports in the time step of the falling edge. Verilator adds the hits of every instance, so the four lanes and the two ends of a link test count as one point. A reset counts as alone when no other reset port moves between its fall and its rise, so the reset at power-up never counts. The points whose names end in apb_after need an APB transfer (set up, or held through the reset) in the first core cycle in which the reset port reads high, and those ending in beat_after an AXI beat offered in that cycle.

Plan
----

Each row names the tests, the assertions and the cover points that check it. A reach check is a test that fails when its case does not occur. A row that nothing checks says so in the last column.

.. list-table::
   :header-rows: 1
   :widths: 14 34 26 14 12

   * - Item
     - Tests
     - Assertions
     - Cover points
     - Open
   * - FE-1 Eight AXI4-Stream channels each way: TLAST, TKEEP on the last beat, TUSER error end, bad TKEEP
     - ``smoke_one_channel``, ``all_channels_both_ways``, ``random_backpressure``, ``short_packets``, ``tkeep_tuser`` (BAD_TKEEP counter and IRQ bit), ``channel_sink_stalled``; model and harness checks in every link test; ``test-vcbuf``
     - ``ysl_vcbuf_sva``: output beat held while waiting, TKEEP 0xFF before the last beat, TUSER only with TLAST
     - none
     - No cover point.
   * - FE-2 Broadcast port each way, 16 messages each side, never dropped
     - ``all_channels_both_ways``, ``broadcast_sink_stalled`` (32 held, none dropped, ``s_bc_tready`` low), ``far_smoke``; ``test-vcbuf`` cases ``broadcast`` and ``bc_depth``
     - ``ysl_vcbuf_sva``: ``bc_tx_valid`` only with the link up, broadcast overrun event against its model
     - none
     - No cover point.
   * - FE-3 APB4 registers: map, reset values, one wait state, PSTRB, PPROT ignored, PSLVERR on unmapped and unaligned offsets, read-only writes ignored
     - ``registers``, ``registers_unaligned``, ``registers_status_reset``; ``test-mgmt`` cases ``read_write``, ``read_only``, ``unmapped``, ``reset_values``, ``first_write``
     - ``ysl_mgmt_sva``: ``pready_only_in_access``, ``pslverr_only_with_pready``, ``one_wait_state_first``, ``one_wait_state_second``, ``access_follows_setup``, ``request_stable_in_transfer``, ``config_changes_on_write``
     - none
     - No cover point.
   * - FE-4 Interrupt, W1C status, saturating counters that clear on write
     - ``registers``, ``far_irq_w1c_meets_event``, ``counter_saturation``, ``tkeep_tuser``; ``test-mgmt`` cases ``irq``, ``counters``, ``saturate``
     - ``ysl_mgmt_sva``: ``irq_follows_status``
     - reach check in ``far_irq_w1c_meets_event``
     -
   * - FE-5 Word codes, CRC-16/CCITT and CRC-8, sequence and polarity fields
     - line checkers in every link test; CRC check values at testbench start; ``test-lib-crc``
     - ``ysl_txfrm_sva``: ``beat_one_crc8_word``, ``beat_one_frame_end``, ``beat_not_empty``
     - none
     - No cover point.
   * - FE-6 Go-back-N retry: NACK, RETRY, replay, ACK timeout, FULL, cumulative ACKs
     - ``word_errors``, ``dense_word_errors``, ``error_delay``, ``control_damaged_in_frame``, ``far_lost_nack``, ``far_lost_retry``, ``far_lost_retry_gap``, ``far_ack_timeout``, ``far_nack_in_replay``, ``far_case1_receiver``, ``far_case1_sender``, ``far_case2_ack_in_replayed_frame``, ``far_case3_ack_at_frame_end``, ``far_two_crc8_one_beat``; ``test-retry``, ``test-rxchk``, ``test-txfrm``; ``make formal`` (retry, bounded depth 9); ``make model``
     - ``ysl_retry_sva`` (all); ``ysl_txfrm_sva``: ``replay_start_requested``, ``replay_taken_while_active``, ``no_new_item_in_replay``, ``ack_only_when_due``, ``nack_only_when_due``; ``ysl_rxchk_sva``: ``a_nack_stable``, ``a_nack_falls_after_sent``, ``a_fb_pulse_known``
     - ``cov_fb_ack``, ``cov_fb_nack``, ``cov_fb_timeout``, ``cov_fb_replay_restart``, ``cov_fb_held``, ``cov_fb_held_taken``, ``cov_fb_pending_both``, ``cov_fb_ignored``, ``cov_full_sent``, ``cov_full_received``, ``cover_replay_cut``, ``cover_two_items``
     - See Coverage results for points not hit.
   * - FE-7 Credit: 64-word data tokens, 8-message broadcast tokens, all free space granted after link init, FCTs sequenced
     - credit bound in every link test; ``far_smoke`` (66 FCTs at link init), ``far_duplicate_fct``, ``channel_sink_stalled``, ``broadcast_sink_stalled``, ``link_reset_software``, ``stress_random`` (credit probe after the drain)
     - ``ysl_vcbuf_sva``: far-end credit and given credit never negative, ``tx_ready`` only within credit, granted plus held words within 512, FCT requests only with the link up, overrun events against their models; ``ysl_txfrm_sva``: ``token_requested_lowest``
     - ``cov_cc4_full_sent_credit_exhausted``, ``cov_cc4_full_received_credit_exhausted``
     -
   * - FE-8 QoS: priority, reservation credit, 64-slot schedule, round robin, flow-control gating
     - ``qos_shares``, ``qos_priority_shares``, ``qos_schedule``, ``qos_saturated_credit_barred``, ``qos_limit_lowered_at_take``, ``qos_grant_across_replay``; ``test-qos`` cases ``priority``, ``round_robin``, ``shares``, ``shares_prio``, ``schedule``, ``sched_write``, ``slot_len_one``, ``flow_gating``
     - ``ysl_qos_sva`` (all); ``ysl_txfrm_sva``: ``grant_take_answers_grant``, ``frame_start_is_granted``, ``frame_start_length``
     - ``cov_qos_key_alone``, ``cov_qos_key_sign``, ``cov_qos_key_priority``, ``cov_qos_key_credit``, ``cov_qos_key_round_robin``; reach check in ``qos_grant_across_replay``
     -
   * - FE-9 Lanes: word alignment from any byte offset, init, FILL deletion, clock compensation, code-error counts, ERR_THRESHOLD
     - every link test (random alignment offset per lane), ``clock_offsets``, ``slow_line``, ``four_lanes_ppm``, ``word_errors`` (LANE_CODE_ERR), ``lane_errors_failover``, ``code_error_burst`` and ``code_error_burst_threshold`` (flagged bytes in consecutive recovered-clock cycles, the lane out on the count past ERR_THRESHOLD); ``test-lane`` (sparse errors, a burst over the threshold, ERR_THRESHOLD + 1 consecutive cycles with one byte flagged), ``test-async-fifo``
     - ``ysl_lane_sva`` (all); ``ysl_async_fifo_sva`` (all)
     - ``cov_lane_off``, ``cov_lane_align``, ``cov_lane_init1``, ``cov_lane_init2``, ``cov_lane_init3``, ``cov_lane_active``, ``cov_lane_off_to_align``, ``cov_lane_align_to_init1``, ``cov_lane_init1_to_init2``, ``cov_lane_init2_to_init3``, ``cov_lane_init3_to_active``, ``cov_lane_init1_to_align``, ``cov_lane_init2_to_align``, ``cov_lane_init3_to_align``, ``cov_lane_active_to_align``, ``cov_lane_init_timeout``
     - Gap: no test holds a lane in INIT1 to INIT3 for 4,096 cycles, so ``cov_lane_init_timeout`` is not hit.
   * - FE-10 Bonding: striping, markers, deskew up to 16 words, the empty beat in every 512
     - ``two_lane_traffic``, ``throughput_two_lanes``, ``four_lanes_3g125``, ``four_lanes_ppm``, ``skew_edge``, ``skew_edge_four_lanes``; ``test-bond``; ``make formal`` (two-lane deskew, bounded depth 13)
     - ``ysl_bond_sva``: ``marker_form``, ``marker_interval``, ``empty_beat_interval``, ``masks_legal``, ``beat_stable``, ``rx_pop_within_avail``; ``ysl_bond_order_sva``: ``order_kept``, ``break_has_cause``
     - none
     - No cover point.
   * - FE-11 Planned lane-set changes, two-ended, at a frame boundary
     - ``skew_edge``, ``skew_edge_four_lanes`` (down and up again with no error counted), ``low_load_power``; ``test-bond``
     - ``ysl_bond_sva``: ``mark_request_honoured``, ``marker_names_set_in_use``, ``set_change_on_switch``; ``ysl_txfrm_sva``: ``bound_ack_follows_request``, ``bound_ack_holds``, ``lane_control_requested``
     - ``cov_set_up_1_to_2``, ``cov_set_up_2_to_4``, ``cov_set_down_2_to_1``, ``cov_set_down_4_to_2``
     -
   * - FE-12 LANE_EN cleared under traffic at one end: that end switches to the largest set of its enabled lanes and sends LFAIL, the far end follows, no replay or break, the lane OFF at the clearing end and unused until its bit is set, LANE_DOWN once at the clearing end. At the far end LANE_DOWN once and the lane in ALIGN when it had not sent STANDBY before the signal went, otherwise no count and the lane in STANDBY, or in ALIGN after a wake. The lane ACTIVE at both ends once the bit is set again
     - ``lane_enable_two_lanes``, ``lane_enable_four_lanes`` (each lane in turn, cleared at A and B by turns, the far end's case taken from its STANDBY words on the line against the arrival of the loss)
     - ``ysl_lane_sva``: ``off_when_disabled``, ``powerdown_when_disabled``; ``ysl_bond_sva``: ``enable_kept_in_use``, ``enable_follows_bit``
     - ``cov_lane_active_to_off``, ``cov_set_follow_lfail``
     - A far lane woken after its standby waits in WAKE without signal, as the specification states. Clearing the same bit at both ends together, clearing every bit, and the ``WAKE_TIMEOUT`` turn-off of a lane still in use are not tested (gap).
   * - FE-13 Failover when a lane leaves ACTIVE, LFAIL, never stalling on a lost lane
     - ``two_lane_loss``, ``lane_cut_one_way``, ``lane_loss_both_ways``, ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``, ``lane_lost_mid_frame``, ``lane_errors_failover``, ``stress_random``
     - ``ysl_bond_sva``: ``marker_names_live_lanes``, ``link_falls_for_cause``, ``hold_needs_link``; ``ysl_lane_sva``: ``down_event_leaves_active``
     - ``cov_set_failover_2_to_1``, ``cov_set_failover_4_to_2``, ``cov_set_follow_lfail``, ``cov_lane_active_to_align``
     -
   * - FE-14 Recovery after a lane loss: first replayed frame delivered within 1,000 core cycles at a 1 µs round trip
     - ``lane_lost_mid_frame``, ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``, ``lane_lost_in_lane_change``, ``last_lane_lost_others_standby`` (timed from the wake), ``lane_rx_reset_mid_traffic``, ``lane_tx_reset_mid_traffic``; each prints a RECOVERY line per direction
     - none
     - reach check: a test that makes the loss hit frames in flight fails when no replayed frame is measured
     - The recovery bound is not timed in ``lane_change_loss_points``.
   * - FE-15 Last active lane lost while the others sleep: wake, switch, replay, no link reset; link failure only after WAKE_TIMEOUT
     - ``last_lane_lost_others_standby``, ``link_reset_wake_timeout``; ``test-bond`` four-lane runs
     - ``ysl_lane_sva``: ``standby_from_active``, ``powerdown_in_standby``
     - ``cov_set_wake_last_lane``, ``cov_lane_standby_to_wake``, ``cov_lane_wake_to_align``, ``cov_lane_wake``, ``cov_reset_cause_wake_timeout``
     -
   * - FE-35 A lane enabled in place of the whole set, committed to standby by the far end from the word after its INIT3: answered, asleep, woken at once, set moved to it, no link reset
     - ``far_commit_one_lane`` (LANE_EN 0x1 to 0x2 at A, 100 ns round trip); B's words on the lane are replaced by STANDBY until B answers, and an LFAIL of A naming the lane is hidden from B meanwhile
     - none
     - none
     - The move is bounded by sleep, wake, the 64-cycle settle and a frame boundary, derived in the test (368 cycles).
   * - FE-36 Two lanes enabled in place of the whole set, both committed by the far end
     - ``far_commit_two_lanes`` (set 0xA, LANE_EN 0x5 and lanes 1 to 2 written at A); both masks reach 0x5
     - none
     - none
     -
   * - FE-37 The only lane of the transmit set committed by the far end while the far transmit set is elsewhere: answered at once, asleep, woken, set moved back to it
     - ``far_commit_only_lane`` (the commitment starts as A's marker beat adding lane 1 leaves, before B can see it)
     - none
     - none
     - B's real lane was never committed, so B's LANE_DOWN and breaks are reported, not judged.
   * - FE-16 Idle frames: one after the last item, then one per IDLE_INTERVAL, never streamed
     - ``far_idle_frames``, ``link_idle_power``, ``counter_saturation``; line checker (interval and marker) in every link test; ``test-txfrm`` cases ``idle`` and ``idle_slow``
     - none
     - none
     - No cover point.
   * - FE-17 Lane-count policy: watermarks, hold times, LANES_MIN and LANES_MAX, standby and wake
     - ``low_load_power``, ``link_idle_power``, ``stress_random`` (random limits); ``test-mgmt`` cases ``power_hold``, ``power_limits``; ``test-lane`` (standby at both ends, standby withdrawn after STANDBY has gone out, STANDBY from one end only, STANDBY left unanswered until the answer is allowed, a committed lane losing its signal with no answer and after 0, 1 or 2 answering STANDBY words, the 64-cycle flush whole and cut short by a loss, and a lane loss counted on a lane that has not sent STANDBY), ``test-bond`` (STANDBY from the far end alone on a lane that a request of this end has just woken, and crossing the request on an awake lane; the 512-cycle vote wait on a lane woken by the far end and the 64-cycle wait on a lane both sets have left; first sets taken apart at the two ends and brought in line; the new lane committed by the far end as it comes up, during the switch onto it and just after it, then woken again; a lane committed at both ends that an up change wants, woken as soon as it sleeps while the other new lane stays out of standby)
     - ``ysl_lane_sva``: ``standby_from_active``, ``powerdown_in_standby``, ``standby_when_committed``, ``committed_when_asked``, ``committed_until_exit``
     - ``cov_lane_active_to_standby``, ``cov_lane_standby``, ``cov_set_up_1_to_2``, ``cov_set_down_2_to_1``
     -
   * - FE-38 A lane that has sent STANDBY goes to standby when the far end answers with 1 to 3 STANDBY words and powers down, with LANE_DOWN and IRQ_STATUS.LANE_DOWN clear and no later wake
     - ``standby_short_answer`` (3.125, 5 and 6.25 Gb/s, 528 to 1,306 ns round trip by seed; the line from B is made to show an answer and a power-down after 1, 2 or 3 words)
     - none
     - none
     - A reach check: the test fails when more words than the case allows reach A or A has sent no STANDBY before the signal goes.
   * - FE-39 The same when no STANDBY word of the far end has arrived before its signal goes
     - ``standby_answer_lost``
     - none
     - none
     - A reach check, as above.
   * - FE-40 A lane that has not sent STANDBY and loses its signal, idle or in the lane set, goes to ALIGN and counts once in LANE_DOWN
     - ``lane_loss_before_standby`` (registers read at A during the cut)
     - none
     - none
     - The lane in the set is cut with every channel saturated.
   * - FE-41 Start-up on a clean line with LANES 4..4 at 3.125 Gb/s and a 1,463 ns round trip: no LANE_DOWN, NACK, break or link reset, and the four-lane set within the bound derived in the test from link-up with every lane ACTIVE
     - ``four_lanes_start_no_loss`` (lane skew by seed, none for seed 1)
     - none
     - none
     -
   * - FE-42 Start-up on a clean line with LANE_EN 0xE and one lane: no LANE_DOWN, NACK, break or link reset, one enabled lane carrying each direction
     - ``three_lanes_start_no_loss`` (rate, round trip and lane skew by seed)
     - none
     - none
     -
   * - FE-18 Escalation and link reset: software request, NACK limit in a window, replays without progress, flow-control error, wake timeout, fresh INIT, ESC_EN
     - ``link_reset_register``, ``link_reset_software``, ``link_reset_nack_limit``, ``link_reset_wake_timeout``, ``far_link_reset_no_progress``, ``far_link_reset_no_progress_nack``, ``far_link_reset_flow_error``, ``escalation_disabled``, ``far_escalation_disabled``, ``core_reset_a``, ``core_reset_b``; ``test-mgmt`` cases ``esc_soft``, ``esc_nack``, ``esc_retry``, ``esc_flow``, ``esc_other``
     - ``ysl_mgmt_sva``: ``reset_not_longer``, ``reset_not_shorter``, ``cause_starts_reset``, ``reset_only_from_cause``, ``fresh_through_reset``, ``link_copies_agree``; ``ysl_reset_sva``: ``lanes_quiet_in_link_reset``, ``no_received_beat_in_link_reset``, ``no_receive_write_in_link_reset``; ``ysl_rxchk_sva``: ``a_quiet_after_link_reset``
     - ``cov_reset_cause_core``, ``cov_reset_cause_software``, ``cov_reset_cause_nack_limit``, ``cov_reset_cause_no_progress``, ``cov_reset_cause_flow_error``, ``cov_reset_cause_wake_timeout``, ``cov_reset_cause_fresh_init``, ``cov_reset_flow_error_escalation_off``
     -
   * - FE-19 What a link reset keeps and drops: cut packet with TLAST and TUSER, rest of a half-sent packet discarded, unsent packets kept
     - ``link_reset_after_tlast``, ``link_reset_tx_discard``, ``link_reset_discard_paused_source``, ``link_reset_keeps_unsent``, ``link_reset_software``; ``test-vcbuf`` cases ``link_reset`` and ``cut_paused`` (two channels cut, one source paused, TREADY from c+27)
     - as FE-18
     - none
     - No cover point.
   * - FE-20 A link reset request in any cycle around link up: one link reset at each end, link up again, exact delivery after
     - ``link_reset_sweep_a``, ``link_reset_sweep_b``, ``link_reset_sweep_both`` (seeds 1 to 3 cover offsets -5 to 40 from the cycle both ends first show LINK_UP), ``link_reset_after_up``
     - as FE-18
     - ``cov_reset_cause_fresh_init``
     -
   * - FE-21 Receive check at four words a beat, one shared CRC-8 checker, hold buffer
     - every link test; ``test-rxchk`` cases ``stream64``, ``short_frames``, ``random``, ``random_clean``, ``random_short``, ``random_loose``, ``overflow``
     - ``ysl_rxchk_sva``: ``a_rxw_from_slot0``, ``a_rxw_two_channels``, ``a_hold_no_overflow``, ``a_hold_write_count``, ``a_verdict_follows_frame``, ``a_descriptors_bounded``, ``a_x_copy_current``, ``a_y_copy_current``
     - ``c_hold_deep``, ``cov_cc2_ack_nack_one_beat``
     -
   * - FE-22 Retry store sized for a 2.5 µs round trip
     - ``long_round_trip``, ``long_round_trip_two_lanes``
     - ``ysl_retry_sva``: ``a_store_bound``, ``a_room``, ``a_room_data``
     - none
     - ``long_round_trip_two_lanes`` is a listed known failure (8.14 and 8.15 Gb/s against 9.2). No cover point.
   * - FE-23 ``cg_test_en`` forces every clock gate open
     - none
     - none
     - none
     - Gap: no test drives ``cg_test_en`` high.
   * - FE-24 The first lane set after ``rst_n`` and after a link reset: the link comes up both ways on enabled lanes that reach ACTIVE, whatever ``LANE_CFG`` held at ``rst_n`` and whichever enabled lane is dead
     - ``link_reset_lane0_cut``, ``link_reset_at_b_lane0_cut``, ``power_up_lane0_cut``, ``lane_cfg_before_link_up``, ``lane_cfg_before_far_power_up``, ``lane0_disabled_after_link_reset``
     - none
     - none
     - The tests allow ``WAKE_TIMEOUT`` plus 4,096 cycles from the cause, and fail on any mask that names a lane whose ``LANE_EN`` bit is clear while the link is up.
   * - FE-25 A code error on the EDF of a data frame: the frame counts once in CRC_ERR, one NACK goes out, FRAMING_ERR, SEQ_GAP and BOND_BREAK do not move, and the replayed frame is delivered exactly once
     - ``far_code_error_edf``
     - none
     - none
     - No cover point.
   * - FE-26 A code error on a data word of a data frame: as FE-25
     - ``far_code_error_data``
     - none
     - none
     - No cover point.
   * - FE-27 A code error on an ACK inside a data frame: as FE-25
     - ``far_code_error_ack_in_frame``
     - none
     - none
     - No cover point.
   * - FE-28 An EOP whose valid-byte count is 0, and one whose count is 5, inside a data frame: as FE-25 for each
     - ``far_eop_count_invalid``
     - none
     - none
     - No cover point.
   * - FE-29 Two invalid words in one data frame (a code error on a data word, then an EOP of count 0): as FE-25, with CRC_ERR counting the frame once
     - ``far_two_invalid_words_in_frame``
     - none
     - none
     - No cover point.
   * - FE-30 A code error on a word between two frames: LANE_CODE_ERR counts it, no NACK, no other error counter moves, both frames delivered
     - ``far_code_error_outside_frame``
     - none
     - none
     - No cover point.
   * - FE-31 Two ends that took different one-lane first sets after ``rst_n`` (LANE_EN 0x3, LANES 1..1, 6.25 Gb/s, 1 µs round trip). From the LANE_CFG write, lane 1 of B->A is cut for 2,500 ns and lane 0 of A->B for 3,167 ns, so that the lanes come up 64 cycles minus one one-way delay apart at A and 64 plus one delay apart at B, and A takes lane 0 and B lane 1. Each end's first marker reaches the other end before it could vote the lane to standby. Expected: both directions on lane 0, the other lane in STANDBY and powered down at both ends, no NACK, gap, break or link reset from LINK_UP on, exact delivery
     - ``first_lanes_differ_6g25``
     - none
     - none
     - The bound is taken from the later LINK_UP and is computed in the test from the 256-cycle wait, one frame, the one-way delay, the 64-cycle standby vote, the 512-cycle vote of a lane not used since link-up (from its ACTIVE entry) and the 64-cycle STANDBY flush. The set-up is a reach check (different TX_MASK at the two ends at LINK_UP). A failure is watched for 40,000 more cycles and reports an end that sends and receives on different powered lanes.
   * - FE-32 As FE-31 at 2.5 Gb/s and a 753 ns round trip
     - ``first_lanes_differ_power_up``
     - none
     - none
     - As FE-31.
   * - FE-33 As FE-31 with LANE_EN 0xF, lanes 2 and 3 cut both ways for 4,167 ns so that they come up last: lanes 1 to 3 in STANDBY at both ends
     - ``first_lanes_differ_four_lanes``
     - none
     - none
     - As FE-31.
   * - FE-34 As FE-31 after a link reset of B (``CTRL.LINK_RST``) with the link up on one lane, the cuts starting with the write, so that A takes lane 1 and B lane 0. LINK_RESETS moves by one at each end
     - ``first_lanes_differ_far_reset``
     - none
     - none
     - As FE-31.
   * - TG-1 Payload of at least 9.2 Gb/s each way, two lanes at 6.25 Gb/s, all channels saturated with 64- to 4,096-byte packets, 1 µs round trip
     - ``throughput_two_lanes`` seeds 21, 5, 7, 11, 31
     - none
     - none
     - A measurement, judged by the test.
   * - TG-2 One corrupted word per 20,000 per lane: 80% of that payload, and every damaged frame delivered within 400 core cycles
     - ``word_errors_two_lanes``, ``error_delay``, ``word_errors``; ``error_delay_heavy`` at ten times the rate
     - none
     - reach check: no corrupted word fails ``word_errors``
     - ``error_delay_heavy`` is a listed known failure (beyond the specified rate).
   * - TG-3 5% load: one lane out of standby for 90% of 500,000 cycles, 70% of storage and pipeline flop-cycles clock-disabled
     - ``low_load_power``; ``make elab`` checks each gate's ``FLOPS``
     - none
     - none
     - A measurement, judged by the test.
   * - TG-4 Schedule compliance exact, reservation shares within 2% over 10,000 frames
     - ``qos_schedule``, ``qos_saturated_credit_barred``, ``qos_limit_lowered_at_take``, ``qos_grant_across_replay`` (every frame judged by the model), ``qos_shares``, ``qos_priority_shares``
     - ``ysl_qos_sva``: ``grant_in_open_slot``, ``credit_within_limit``
     - ``cov_qos_key_credit``, ``cov_qos_key_round_robin``
     -
   * - CC-1 A NACK arriving while ACKed frames are being deleted
     - ``far_nack_while_freeing``; ``test-retry`` case ``nack_free``; ``make model``
     - ``ysl_retry_sva``: ``a_free_covered``, ``a_free_in_range``, ``a_replay_order``
     - ``cov_cc1_nack_while_freeing``
     -
   * - CC-2 An ACK and a NACK in one beat
     - ``far_ack_nack_one_beat``, ``far_nack_ack_one_beat``; ``test-retry`` case ``beat_orders``; ``test-rxchk`` case ``ack_nack_beat``
     - ``ysl_retry_sva``: ``a_ack_taken_pol``, ``a_nack_taken_pol``, ``a_replay_cause``
     - ``cov_cc2_ack_nack_one_beat``, ``cov_fb_ack_then_nack``, ``cov_fb_nack_then_ack``
     -
   * - CC-3 A lane lost during a lane-count change
     - ``lane_lost_in_lane_change``, ``lane_change_loss_points`` seeds 1 and 2 (four points of the handshake, up and down, two and four lanes)
     - ``ysl_bond_sva``: ``marker_names_live_lanes``, ``masks_legal``
     - ``cov_cc3_loss_while_waking``, ``cov_cc3_loss_while_asking_down``, ``cov_cc3_loss_at_planned_switch``; reach check in ``lane_change_loss_points``
     -
   * - CC-4 FULL while the far end's credit is exhausted
     - ``far_full_credit_tx``, ``far_full_credit_rx``, ``far_dr12_no_full_in_replay``; ``test-txfrm`` case ``full``; ``test-rxchk`` case ``full``
     - ``ysl_retry_sva``: ``a_window``, ``a_room``
     - ``cov_cc4_full_sent_credit_exhausted``, ``cov_cc4_full_received_credit_exhausted``
     -
   * - CC-5 A saturated reservation credit while the schedule bars the top-priority channel
     - ``qos_saturated_credit_barred``; ``test-qos`` case ``barred_top``
     - ``ysl_qos_sva``: ``credit_within_limit``, ``grant_in_open_slot``
     - ``cov_cc5_saturated_top_barred``
     -
   * - IN-1 Each channel delivers exactly the packets sent, in order, through word errors, lane losses and lane-count changes
     - model in every link test; ``word_errors``, ``dense_word_errors``, the lane-loss tests of FE-13, ``lane_lost_in_lane_change``, ``lane_change_loss_points``, ``stress_random`` seeds 1 to 10
     - ``ysl_bond_order_sva``: ``order_kept``; ``ysl_retry_sva``: ``a_replay_order``, ``a_items_in_order``
     - the points of CC-3, FE-11 and FE-13
     - ``stress_random`` seeds 5, 6 and 10 are listed known failures (lanes written without a switch marker after every lane TX was reset).
   * - IN-2 No receive buffer takes words beyond the credit it granted
     - credit bound in every link test; ``channel_sink_stalled``, ``far_link_reset_flow_error``, ``stress_random`` (credit probe)
     - ``ysl_vcbuf_sva``: granted plus held words within 512 per channel, overrun event against its model
     - ``cov_reset_cause_flow_error``, ``cov_cc4_full_received_credit_exhausted``
     -
   * - IN-3 The retry store frees only frames covered by a valid ACK and holds at most 63 unacknowledged sequence numbers
     - line checker window bound in every link test; ``far_full_credit_tx``, ``far_stale_ack``; ``test-retry`` case ``window``; ``make formal`` (retry); ``make model``
     - ``ysl_retry_sva``: ``a_free_covered``, ``a_free_in_range``, ``a_window``, ``a_outstanding``, ``a_store_bound``; ``ysl_retry_formal_sva`` (all)
     - ``cov_fb_ack``, ``cov_fb_ignored``, ``cov_full_sent``
     - ``make formal`` fails (bounded depth 9, the unbounded task does not finish).
   * - IN-4 A stale ACK or frame from before a retry, caught by polarity, changes nothing
     - ``far_stale_ack``, ``far_stale_frame``; ``test-retry`` case ``stale``; ``make model``
     - ``ysl_retry_sva``: ``a_ack_taken_pol``, ``a_nack_taken_pol``; ``ysl_retry_formal_sva``: ``a_formal_wrong_polarity``; ``ysl_rxchk_sva``: ``a_ack_stale_ignored``, ``a_nack_stale_ignored``
     - ``cov_fb_stale``
     - No cover point for a stale frame at the receiver.
   * - RS-1 ``rst_n`` of A alone in mid-traffic, with AXI beats and an APB read in the first cycle after it
     - ``core_reset_a`` (a read held through the reset and one set up in the first cycle after it, every source offering a beat); harness reset-port window
     - ``ysl_reset_sva``: ``core_entry``, ``core_ports_quiet``, ``lanes_quiet_in_core_reset``; ``ysl_mgmt_sva``: ``ports_quiet_in_reset``, ``held_access_completes``
     - ``cov_core_reset_mid_traffic``, ``cov_core_reset_apb_after``, ``cov_core_reset_beat_after`` (shared with RS-2, because the points add both ends)
     -
   * - RS-2 ``rst_n`` of B alone in mid-traffic, with AXI beats and an APB read in the first cycle after it
     - ``core_reset_b``, ``core_reset_both``; harness reset-port window
     - as RS-1
     - as RS-1
     -
   * - RS-3 ``tx_lane_rst_n`` alone in mid-traffic, with AXI beats and an APB read in the first core cycle after it
     - ``lane_tx_reset_mid_traffic`` (B, two lanes, saturated), ``lane_tx_reset_a``, ``lane_tx_reset_b``; harness zero check of ``phy_tx_data`` and ``phy_tx_k``
     - ``ysl_reset_sva``: ``tx_entry``, ``tx_ports_quiet``; ``ysl_lane_sva``: ``tx_zero_in_reset``; ``ysl_async_fifo_sva``: ``wr_ready_in_reset``, ``rd_valid_in_reset``, ``wr_zero_in_flush``, ``rd_zero_in_flush``
     - ``cov_lane_tx_reset_mid_traffic``, ``cov_lane_tx_reset_apb_after``, ``cov_lane_tx_reset_beat_after``
     -
   * - RS-4 Each ``rx_lane_rst_n[i]`` alone in mid-traffic, with AXI beats and an APB read in the first core cycle after it
     - ``lane_rx_reset_mid_traffic`` (B, four lanes, lanes 3, 2, 1 and 0 in turn), ``lane_rx_reset_a``, ``lane_rx_reset_b``
     - ``ysl_reset_sva``: ``rx_entry``; ``ysl_lane_sva``: ``rx_nothing_in_reset``, ``rx_only_when_active``; ``ysl_async_fifo_sva`` as RS-3
     - ``cov_lane_rx0_reset_mid_traffic`` to ``cov_lane_rx3_reset_beat_after`` (three points for each lane)
     -
   * - DR-1 JUDGE alone owns the receive state and chains two items of a beat
     - ``all_channels_both_ways``; ``test-rxchk`` case ``dr1``
     - none
     - ``cover_two_items``
     -
   * - DR-2 Replay starts at a frame boundary, a half-sent new frame joins it, a replayed frame is cut off
     - ``far_dr2_nack_mid_frame``; ``test-txfrm`` cases ``dr2`` and ``cut``; ``test-retry`` case ``dr2``
     - ``ysl_txfrm_sva``: ``replay_start_requested``, ``no_new_item_in_replay``
     - ``cover_replay_cut``, ``cov_fb_replay_restart``
     -
   * - DR-3 Broadcast tokens grant 8 messages
     - ``all_channels_both_ways``, ``far_smoke``, ``broadcast_sink_stalled``; ``test-vcbuf`` case ``broadcast``
     - as FE-2
     - none
     - No cover point.
   * - DR-4 bond never stalls on a lane that has left ACTIVE
     - ``two_lane_loss``, ``lane_lost_mid_frame``; ``test-bond`` four-lane runs
     - none
     - ``cov_set_failover_2_to_1``, ``cov_set_failover_4_to_2``
     - No assertion.
   * - DR-5 Losing the last active lane while others sleep is not link failure
     - ``last_lane_lost_others_standby``; ``test-bond`` four-lane runs
     - as FE-15
     - ``cov_set_wake_last_lane``
     -
   * - DR-6 One ACK per frame, the measured packet mix
     - ``throughput_two_lanes``, ``throughput_one_lane``
     - none
     - none
     - A measurement, judged by the test.
   * - DR-7 Error to delivery within 400 cycles, two-loop case
     - ``word_errors``, ``word_errors_two_lanes``, ``error_delay``
     - none
     - none
     - A measurement, judged by the test.
   * - DR-8 One truly empty beat in every 512
     - ``four_lanes_ppm``
     - ``ysl_bond_sva``: ``empty_beat_interval``
     - none
     - No cover point.
   * - DR-9 The receive write path never stalls on a bank conflict
     - ``test-vcbuf`` case ``random``; every link test
     - ``ysl_rxchk_sva``: ``a_rxw_two_channels``
     - none
     - No cover point.
   * - DR-10 A lane sleeps only after STANDBY both ways
     - ``low_load_power``, ``standby_answered_then_withdrawn`` (STANDBY withdrawn by a two-lane LANE_CFG written once both ends have sent it, the far end powers down); ``test-lane``
     - ``ysl_lane_sva``: ``standby_from_active``
     - ``cov_lane_active_to_standby``
     -
   * - DR-11 The lane count doubles only after the up-hold time
     - ``low_load_power``; ``test-mgmt`` case ``power_hold``
     - none
     - ``cov_set_up_1_to_2``
     - No assertion.
   * - DR-12 No FULL during a replay
     - ``far_dr12_no_full_in_replay``; ``test-txfrm`` case ``full``
     - none
     - ``cov_full_sent``
     - No assertion.
   * - DR-13 The store limits fast four-lane rates at a 2.5 µs round trip
     - ``long_round_trip_two_lanes``
     - as FE-22
     - none
     - Listed known failure.
   * - SR-1 The fresh flag makes the far end reset its link state
     - ``core_reset_a``, ``core_reset_b``, ``link_reset_sweep_a``, ``link_reset_sweep_b``, ``init_fresh_flag_corrupted`` (one INIT word with a false fresh flag resets nothing)
     - ``ysl_mgmt_sva``: ``fresh_through_reset``; ``ysl_lane_sva``: ``new_fresh_only_when_up``
     - ``cov_reset_cause_fresh_init``
     -
   * - SR-2 Frame words reach the receive buffer only once judged
     - ``far_sr2_duplicate_then_new``; ``test-rxchk`` case ``review``
     - ``ysl_rxchk_sva``: ``a_hold_no_overflow``, ``a_hold_write_count``
     - ``c_hold_deep``
     -
   * - SR-3 A marker before every RETRY and idle frame, realignment on any marker out of line
     - ``fill_corrupt_light``, ``fill_corrupt_saturated``, ``data_into_fill_light``, ``data_into_fill_saturated``; ``marker_count_flip_two_lanes``, ``marker_count_flip_four_lanes``, ``marker_count_flip_two_lanes_6g25``, ``marker_code_error_two_lanes``, ``marker_code_error_four_lanes`` (one damaged lane marker: one bond break, one NACK, one replay, the lost item accepted within 400 core cycles); ``test-bond`` phases ``damaged markers on four lanes`` and ``damaged markers on two lanes``; line checker marker checks
     - ``ysl_bond_sva``: ``mark_request_honoured``, ``marker_interval``
     - reach checks in the four damaged-word tests and the five damaged-marker tests
     -
   * - SR-4 Recovering clears on the first good item of the new polarity
     - ``far_lost_retry``, ``far_lost_retry_gap``, ``far_case1_receiver``; ``test-rxchk`` case ``lost_retry``; ``make model``
     - none
     - none
     - No assertion and no cover point.
   * - SR-5 A QoS grant is checked against the slot when the frame starts
     - ``qos_schedule``, ``qos_grant_across_replay``
     - ``ysl_qos_sva``: ``grant_in_open_slot``
     - reach check in ``qos_grant_across_replay``
     -
   * - BR-1 Failover on the next due marker, markers never name a lost lane
     - ``lane_lost_one_way_two_lanes``, ``lane_lost_one_way_four_lanes``; ``test-bond`` phase ``failover on a due marker``
     - ``ysl_bond_sva``: ``marker_names_set_in_use``, ``marker_names_live_lanes``
     - ``cov_set_failover_2_to_1``, ``cov_set_failover_4_to_2``
     -
   * - LW-1 Data-store room counts the items txfrm has started
     - ``long_round_trip_two_lanes``; ``test-retry``
     - ``ysl_retry_sva``: ``a_room``, ``a_room_data``, ``a_store_bound``; ``ysl_txfrm_sva``: ``reports_were_started``, ``owed_only_by_started``, ``writes_were_owed``
     - none
     - Listed known failure (throughput at 2.5 µs).
   * - LW-2 A frame goes between FCTs while at most two wait
     - ``throughput_two_lanes`` (five seeds)
     - none
     - ``cover_token_after_token`` (not required)
     - No assertion.
   * - LW-3 A marker that adds lanes waits for empty queues
     - ``skew_edge``, ``skew_edge_four_lanes``
     - none
     - ``cov_set_up_1_to_2``, ``cov_set_up_2_to_4``
     - No assertion.
   * - LW-4 No packet discarded after a link reset just after TLAST
     - ``link_reset_after_tlast``
     - none
     - none
     - No assertion and no cover point.
   * - LW-5 One FLOW_ERR per flow-control error
     - ``far_link_reset_flow_error``
     - ``ysl_vcbuf_sva``: overrun event against its model
     - ``cov_reset_cause_flow_error``
     -
   * - LW-6 Unaligned APB offsets are unmapped
     - ``registers_unaligned``; ``test-mgmt``
     - none
     - none
     - No assertion and no cover point.
   * - LW-7 QoS and mgmt unit tests and checkers
     - ``test-qos``, ``test-mgmt``
     - ``ysl_qos_sva`` (all), ``ysl_mgmt_sva`` (all)
     - the points of FE-8 and FE-18
     -
   * - LW-8 Gate ``FLOPS`` checked, free-running storage counted
     - ``make elab``; ``low_load_power``
     - none
     - none
     - Checked by ``make elab``.
   * - LW-9 Registered link-reset copies, ports quiet while the logic is in reset
     - harness reset-port window in every link test; ``core_reset_a``, ``core_reset_b``
     - ``ysl_reset_sva`` (all); ``ysl_reset_copy_sva`` (all)
     - the points of RS-1 to RS-4
     -
   * - LW-10 A link reset requested as both ends come up makes them reset each other
     - ``link_reset_sweep_a``, ``link_reset_sweep_b``, ``link_reset_sweep_both``, ``link_reset_after_up``
     - ``ysl_mgmt_sva``: ``cause_starts_reset``, ``reset_only_from_cause``
     - ``cov_reset_cause_fresh_init``
     -
   * - LW-11 A NACK lost while the far receiver realigns leaves both directions waiting for the ACK timeout
     - ``lane_rx_reset_mid_traffic``, ``lane_tx_reset_mid_traffic`` (print the gap)
     - ``ysl_rxchk_sva``: ``a_nack_again``
     - ``c_nack_again_on_set_change`` (not required)
     - Not fixed in the RTL. No bound is checked.
   * - LW-12 Receive space returns when a word leaves on ``m_axis``
     - ``stress_random`` seeds 1 and 2 (credit probe), ``channel_sink_stalled``
     - ``ysl_vcbuf_sva``: granted plus held words within 512 per channel
     - none
     - No cover point.
   * - RB-1 A replay at four entries a cycle with ``rp_ready`` low for two cycles loses a group
     - none
     - ``ysl_retry_sva``: ``a_fifo_bound``, ``a_pop_only_into_room``, ``a_skid_never_overwritten``, ``a_out_never_overwritten``, ``a_replay_order``
     - ``cover_replay_taken`` (not required)
     - Gap: needs ``test-retry`` with ``rp_ready`` low for one to three cycles during a full-rate replay.
   * - RB-2 A NACK during a full-rate replay lets an old group follow RETRY
     - ``far_nack_in_replay``, ``far_replay_restarts``
     - ``ysl_txfrm_sva``: ``replay_not_taken_after_start``, ``replay_taken_while_active``
     - ``cover_replay_cut``, ``cov_fb_replay_restart``
     - Gap: needs ``test-txfrm`` and ``test-retry`` with a NACK during a full-rate replay and a replay that ends while ``rp_ready`` is low.
   * - RB-3 An APB access set up in the first cycle after ``rst_n`` rises
     - ``core_reset_a``, ``core_reset_b``, ``core_reset_edges_a``, ``core_reset_edges_b``; ``test-mgmt`` case ``reset_access``
     - ``ysl_mgmt_sva``: ``held_access_completes``, ``access_follows_setup``
     - ``cov_core_reset_apb_after``, which a read held through the reset also hits
     -
   * - RB-4 ``ln_rx_pop`` fanout and the lane head after a pop
     - ``throughput_one_lane``, ``four_lanes_ppm``
     - ``ysl_lane_sva``: ``rx_head_keeps_unpopped``, ``rx_head_moves_by_pop``, ``rx_pop_within_avail``
     - none
     - Gap: needs ``test-lane`` with a pop in every cycle at 6.25 Gb/s. Open for timing.
   * - RB-5 A frame accepted in the cycle an ACK is placed keeps the ACK due
     - ``far_ack_after_last_frame``
     - ``ysl_rxchk_sva``: ``a_ack_reason_due``
     - none
     - The link test checks that the last frame is acknowledged without later traffic. No unit test forces the exact cycle.
   * - RB-6 A second NACK reason inside the two-cycle window
     - ``far_second_nack_reason`` (a listed known failure)
     - ``ysl_rxchk_sva``: ``a_nack_withdrawn``, ``a_nack_stable``
     - none
     - Open in the RTL. ``far_second_nack_reason`` fails when the new reason is judged nine cycles before the repeated NACK reaches the far end.
   * - RB-7 A take in the last cycle of a slot that bars the granted channel
     - ``qos_shares``, ``qos_schedule``; ``test-qos`` case ``barred_top``
     - ``ysl_qos_sva``: ``take_after_grant``, ``one_take_per_grant``
     - none
     - Gap: no test forces a take in the last cycle of a slot that bars the channel.
   * - RB-8 Recovery loop stages added by the registered boundaries
     - ``error_delay``, ``word_errors_two_lanes``
     - none
     - none
     - A measurement, judged by the tests.
   * - RB-9 A schedule write reaches the grants four cycles after its access
     - ``test-qos`` case ``sched_write``, ``qos_schedule_write``
     - ``ysl_qos_sva``: ``grant_in_open_slot``
     - none
     - ``qos_schedule_write`` writes the schedule under traffic, with the 100-cycle line tolerance of ``qos_schedule``, so the four-cycle rule itself is seen only in ``test-qos``.
   * - RB-10 Ports inactive in every cycle of each reset
     - harness reset-port window in every link test; the tests of RS-1 to RS-4
     - ``ysl_reset_sva``: ``core_ports_quiet``, ``tx_ports_quiet``; ``ysl_mgmt_sva``: ``ports_quiet_in_reset``; ``ysl_lane_sva``: ``tx_zero_in_reset``
     - the reset points of RS-1 to RS-4 that end in mid_traffic
     -
   * - RB-11 ``irq`` one cycle after its status bit
     - ``test-mgmt`` cases ``irq``, ``irq_after_writes``
     - ``ysl_mgmt_sva``: ``irq_follows_status``
     - none
     - No cover point.
   * - RB-12 A lane-set control replaced in the cycle it is placed
     - none
     - ``ysl_txfrm_sva``: ``lane_control_not_twice``, ``lane_control_requested``
     - none
     - Gap: open in the RTL, and needs ``test-bond`` with a lane loss in the cycle an LREQ is placed.

Coverage results
----------------

The figures below are from ``make coverage`` over the 92 link runs of its list and the unit runs of retry, rxchk and vcbuf.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``ysl_vcbuf``
     - 247 of 247 (100.0%)
     - 246 of 246 (100.0%)
   * - ``ysl_qos``
     - 86 of 86 (100.0%)
     - 30 of 30 (100.0%)
   * - ``ysl_txfrm``
     - 388 of 388 (100.0%)
     - 220 of 220 (100.0%)
   * - ``ysl_retry``
     - 158 of 158 (100.0%)
     - 122 of 122 (100.0%)
   * - ``ysl_rxchk``
     - 541 of 542 (99.8%)
     - 261 of 266 (98.1%)
   * - ``ysl_bond``
     - 419 of 446 (93.9%)
     - 226 of 238 (95.0%)
   * - ``ysl_lane``
     - 262 of 267 (98.1%)
     - 148 of 148 (100.0%)
   * - ``ysl_mgmt``
     - 169 of 169 (100.0%)
     - 102 of 108 (94.4%)
   * - ``ysl_top``
     - 4 of 4 (100.0%)
     - none
   * - library (``rtl/lib``)
     - 34 of 34 (100.0%)
     - 30 of 30 (100.0%)
   * - design
     - 2,308 of 2,341 (98.6%)
     - 1,385 of 1,408 (98.4%)

The lines never run are a partner's request that replaces this end's own up or down change and the release of a transmit set from a lane the far end has committed to standby (``ysl_bond_ctrl``), a far end that chose another first lane set (``ysl_bond_rx``, reached in ``test-bond`` only), a fresh INIT word that finds the far generation unknown (``ysl_lane_rx``) and a single-word control of an unknown type with a good CRC-8 (``ysl_rxchk_anls``). ``build/cov/missed.txt`` lists every point never hit after a run.

The cover points below were reached by no run of the coverage list when the list was drawn up. They are listed in ``dv/cov/known_misses.txt``, which ``make coverage`` reports as known misses rather than failures, and each names the test that would reach it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test that would reach it
   * - ``cov_fb_pending_both``
     - A far-end test whose ACK and NACK both reach layer 1 while it is busy, for example an ACK and a NACK in one beat timed to arrive in the cycle of ``rp_start`` of an earlier NACK.
   * - ``cov_reset_flow_error_escalation_off``
     - ``far_escalation_disabled`` or ``far_link_reset_flow_error`` with a frame beyond credit while ``CTRL.ESC_EN`` is clear.
   * - ``cov_lane_tx_reset_apb_after``, ``cov_lane_rx0_reset_apb_after`` to ``cov_lane_rx3_reset_apb_after``
     - ``lane_tx_reset_mid_traffic`` and ``lane_rx_reset_mid_traffic`` submit their APB read one core cycle after they see the port high, so it is usually set up in the second or third core cycle. A lane's RX point is reached only where the phase of the recovered clock falls right, and which lanes that is changes with the timing of the RTL (lanes 1 and 2 in the present run). Submitting the read where the harness releases the port, as ``on_core_reset_end`` does for ``rst_n``, would reach them.

The points of ``dv/sva/ysl_cover_top.sv`` are registered before they are counted, because the harness drives the ports in the time step of the falling edge.

Gaps
----

- ``clock_gates_forced_open`` drives ``cg_test_en`` (FE-23) and fails, a listed known failure, because qos needs its gates to hold its credits. ``far_lane_init_timeout`` holds a lane in init past the 4,096-cycle timeout (FE-9).
- LANE_EN is cleared at one end at a time. Clearing the same bit at both ends together, clearing every bit of the set, and the ``WAKE_TIMEOUT`` turn-off of a lane still in use are not tested.
- RB-1, RB-4, RB-7 and RB-12 have no test of their own yet. RB-12 needs a lane loss in the exact cycle an LREQ is placed.
- No link test sets up an APB access in the first core cycle after a lane TX or lane RX reset (RS-3, RS-4), although ``lane_tx_reset_mid_traffic_a`` and ``lane_rx_reset_mid_traffic_a`` repeat those resets at end A. The cover points that no test reaches are listed in ``dv/cov/known_misses.txt``.
- The recovery bound is not timed in ``lane_change_loss_points``, whose line watch takes the same hook as the recovery probe.
