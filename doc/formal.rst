Formal checks of the retry unit
===============================

We check ``ysl_retry`` with SymbiYosys inside the wrapper ``formal/ysl_retry_formal.sv``. The wrapper drives the unit from a framer model and a feedback model written from the unit contracts, and holds every property as an immediate assertion. The properties are also written as concurrent SVA in ``dv/sva/ysl_retry_formal_sva.sv``, which ``make test-retry`` compiles and binds to the full-size unit.

Every flop behind ``ysl_clock_gate`` is moved onto ``clk`` with the gate enable as a clock enable by ``formal/ungate.tcl``, so one solver step is one cycle. This assumes that every gate enable is settled before the rising edge, which holds because every enable is a function of ``clk`` flops and cycle-stable inputs.

Size
----

The proofs run on a reduced unit built through the module parameters of ``ysl_retry``. At the default values the parameters give the full-size design, so only the values below differ.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Formal size
   * - ``STORE_WORDS`` (data store entries)
     - 1,024
     - 16 (four banks of four rows)
   * - ``SEQ_ROWS`` (seq table)
     - 64
     - 4
   * - ``BC_ROWS``, ``FCT_ROWS``
     - 16, 64
     - 4, 4
   * - ``FRAME_RESERVE`` (data entries held back for two frames)
     - 140
     - 12

Sequence numbers keep their 7 bits and modulo-128 arithmetic. The seq table bounds the window, so the limit of 63 outstanding items becomes 3 (``SEQ_ROWS`` - 1), and the room flags allow at most 1 item counted and pending (``SEQ_ROWS`` - 3). A data frame of the framer model is SDF, one to four data words and its end entry, so it spans one or two replay groups, and 12 entries hold back two such frames.

The data entries are not abstracted to free values. Instead the wrapper keeps mirrors of the seq table, the broadcast and token rows and the data store, written from the framer's own writes in the cycle the unit writes its copy, and every expected value is taken from a mirror. Helper invariants state that each valid mirror row or entry equals the unit's.

Tasks
-----

``make formal`` runs the tasks below in turn, each with a limit of 300 s. A task that does not end in ``DONE (PASS`` fails ``make formal``.

The proof tasks are k-induction (``mode prove``) through smtbmc. The induction length is the ``depth`` of the task in ``formal/ysl_retry.sby``. Run times are wall-clock on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Induction length or depth
     - Run time
     - Result
   * - ``prove_ack``
     - k-induction, smtbmc yices
     - 12
     - 16 to 31 s
     - proved
   * - ``prove_walk``
     - k-induction, smtbmc bitwuzla
     - 3
     - 767 s (309 s of process time)
     - proved, but past the 300 s limit, so the task fails ``make formal``
   * - ``prove_pipe``
     - k-induction, smtbmc bitwuzla
     - 4
     - 680 s (416 s of process time)
     - proved, but past the 300 s limit, so the task fails ``make formal``
   * - ``bmc``
     - bounded, abc bmc3, every assertion of the wrapper
     - 13 cycles from the reset cycle
     - 147 to 203 s
     - passes
   * - ``cover``
     - smtbmc bitwuzla
     - 16
     - 103 to 107 s
     - passes, see below

``cover`` reaches a wrong-polarity feedback word in step 4, a full window of 3 items and an ACK that frees every reported item in step 7, a replay restarted inside a replay in step 8 and an ACK timeout in step 9. A replay group of four entries is taken in step 11 and a second group in step 12, so ``bmc`` checks the first groups of a replay but not a whole replay of several items.

To see that the proofs are not vacuous, two one-line faults were applied to a copy of the RTL outside the repository, one at a time: the polarity test removed from ``take_valid``, and ``ROOM_ITEMS`` one higher. ``prove_ack`` failed on each, at ``wrong_pol_req`` in step 4 and at ``window_started`` in step 7.

Each proof task builds on the ones before it on the same model. ``prove_walk`` assumes the assertions that ``prove_ack`` proves, and ``prove_pipe`` assumes those of both, which is sound because no task assumes anything proved after it. The bounded task ``bmc`` asserts every property with no assumption beyond the environment.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Task
   * - The stores free only items covered by a valid ACK: acked moves at most to the newest reported item, only to a sequence that a feedback word of the then current polarity named, and the free pointers become the pointers stored after that item
     - ``free_in_range``, ``free_covered``, ``free_exact_data``, ``free_exact_bc``, ``free_exact_fct``
     - ``prove_ack``
   * - At most 3 sequence numbers are unacknowledged (63 at full size), counted from started items, reported items and the ``outstanding`` output
     - ``window_started``, ``window_reported``, ``window_outstanding``
     - ``prove_ack``
   * - An ACK or NACK taken with the old polarity changes nothing: acked, the free command, ``rp_req`` and ``p_tx`` keep their values
     - ``wrong_pol_acked``, ``wrong_pol_free``, ``wrong_pol_req``, ``wrong_pol_p_tx``
     - ``prove_ack``
   * - A replay sends the unacknowledged items in sequence order. The walk issues items from acked + 1, each whole and in order, skipping only items that an ACK freed meanwhile, up to the newest item. Every issued group leaves the unit unchanged, in issue order, with the entries, broadcast message or token that the framer stored for it. ``p_tx`` toggles in the cycle after ``rp_start`` and holds until the replay ends
     - ``issue_*``, ``walk_*`` (prove_walk); ``track_in_order``, ``track_size``, ``track_content``, ``replay_drained``, ``replay_complete``, ``replay_in_replay`` (prove_pipe); ``replay_toggles``, ``replay_holds_pol`` (prove_ack)
     - ``prove_walk``, ``prove_pipe``, ``prove_ack``
   * - After a NACK the replay starts within a bound: a NACK waits in the pending register at most 4 cycles before layer 1 takes it or a newer NACK replaces it, and a valid NACK raises ``rp_req`` in the next cycle. After ``rp_start`` the first group is offered within 8 cycles, plus 4 for every move of acked during the wait, unless the replay ends or a NACK restarts it
     - ``nack_wait``, ``nack_requests`` (prove_ack); ``replay_first`` (bmc only)
     - ``prove_ack``, ``bmc``

The group content is checked for one group that the solver picks at its issue (``pick_track``), so the check covers every group. The tracked group's place in the pipeline (S1, S2, a FIFO row, skid or output register) and the number of groups ahead of it are ghost state.

Helper invariants
-----------------

The helpers are assertions like the properties, so each is proved too. They fall into these groups:

- reset copies of the unit agree with the wrapper's view of ``rst_n`` and ``link_reset``;
- framer model state is well formed (started items, body entries of the open frame, entries written since the newest end entry);
- store pointers after the intake stage and at the port equal the framer's counts, and ``acked_copy_reg`` equals ``acked_seq_reg``;
- the watched item's seq table row holds its pointers, and a feedback word waiting in the port register or the pending register that names it was seen with its polarity;
- mirrors: valid mirror rows and entries equal the unit's, the pending bank writes are the framer's writes of two cycles before, and every live or walked entry is valid;
- the items from acked to the newest are held in their rows, each row follows from the row before it and its kind (a data frame has at least three entries), and the newest row gives the current write pointers;
- the stores are never overfilled (``store_data``, ``store_bc``, ``store_fct``, and one frame less while the room flag is high);
- walk state: row select, pointers at the item boundary, entries left in the item, and its place against the issue checker;
- pipeline counts, and the tracked group's place and content.

What is assumed
---------------

- Items are started only with room of their kind, at most three are started and not reported, and they are reported in order, up to two in a cycle with at most one frame end and at most one FCT. ``st_pend_items`` is the number started and not reported, and ``st_pend_data`` charges every started data frame six entries less those it has written.
- A data frame writes its end entry in the cycle it is reported. No other end entry is written.
- Nothing is started or reported from the framer's replay decision until the replay ends, and ``rp_start`` comes only with ``rp_req`` at a frame boundary or inside a replay.
- Feedback is any word in any cycle, at most one a cycle. ``cfg_ack_timeout`` is 2 to 8 cycles. ``retry_hold`` and ``rp_ready`` are free. ``link_reset`` can come in any cycle, and the unit, the models and the checks act on it one cycle later.

What is not covered
-------------------

- The replay order and content (property 4) are proved at the reduced size, but ``prove_walk`` (induction length 3) and ``prove_pipe`` (induction length 4) each run past the 300 s limit on the shared machine, so ``make formal`` fails them and property 4 counts as a miss there. Within the limit its result is ``bmc`` to depth 13, which reaches the first two groups of a replay (``cover``) but not a whole replay of several items.
- The first-group bound (``replay_first``) is checked only by ``bmc``, to depth 13. It is a bounded-response property, and k-induction would need an induction length above the bound itself (8 cycles plus 4 for every ACK in the wait) or a ranking invariant over the walk, which we did not write.
- The proofs are for the reduced size. At full size the window is 63 items and a data frame is up to 130 entries. The SVA versions check the full-size unit in ``make test-retry``, in simulation only.
- ``free_covered`` accepts any word of the right polarity and sequence since link reset. A held word taken after two polarity toggles is valid under the specification and is accepted.
- The room rule that a frame of more than four data words holds the next start for a cycle belongs to txfrm and is not in the framer model, which writes frames of at most four data words. The store limits are proved for that framer only (``store_data`` and its neighbours, ``prove_walk``).
- The ACK timer value, the event outputs and the effect of ``retry_hold`` are not checked.

Concurrent SVA in simulation
----------------------------

``dv/sva/ysl_retry_formal_sva.sv`` holds the same properties for the full-size unit: frees (``a_formal_free_in_range``, ``a_formal_free_covered``, ``a_formal_free_exact``), window and stores, wrong polarity, replay order and completion, replay polarity (``a_formal_replay_toggles``, ``a_formal_replay_holds_pol``), the NACK bound (``a_formal_nack_wait``, ``a_formal_nack_requests``), the first-group bound (``a_formal_replay_first``) and the replay length bound. The layer 1 signals that the bind in ``dv/sva/bind_retry.sv`` does not pass are read by upward reference. ``make test-retry`` compiles it (it is in ``RETRY_SVA``), and all 18 runs of the unit test passed with it.

Two-lane deskew
===============

We check the bond receiver ``ysl_bond_rx`` with SymbiYosys inside the wrapper ``formal/ysl_bond_formal.sv``. The wrapper holds a transmitter model, two lanes as delay lines in front of lane FIFOs, and the checks. The transmitter sends one-lane beats on lane 0, then the switch marker beat with mask 0011 on both lanes, then two words a lane per beat with marker beats at any beat. Each lane delays its words by a constant number of cycles that the solver picks from 0 to ``SKEW``. A cycle carries two words a lane, so a skew of ``SKEW`` cycles is ``2 * SKEW`` words. Lanes 2 and 3 stay outside the set and empty. Every data word carries a 4-bit key that counts up from 0 in transmit order.

The clock gate of the assembly buffer is replaced by ``formal/ysl_clock_gate_open.v`` with ``cg_test_en`` tied high, which is exact because the real gate passes the clock whenever ``test_en`` is high.

``make formal`` runs the bonding tasks through the target ``formal-bond``, each with a limit of 900 s. A task that does not finish within it fails.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
     - SVA, run in Verilator
   * - Every word that leaves the receiver carries the next key, so words leave in transmit order with none lost or repeated
     - ``order_kept``
     - ``order_kept`` in ``dv/sva/ysl_bond_order_sva.sv``, bound to ``ysl_bond`` in ``make test-bond``
   * - No break and no marker error while every lane of the set stays ACTIVE with no code error
     - ``break_has_cause``
     - ``break_has_cause`` in the same checker
   * - The lane FIFOs never overflow, so the receiver keeps up with the line at the largest skew
     - ``fifo_room_0``, ``fifo_room_1``
     - none, the FIFOs belong to the model
   * - No pop on a lane outside the two
     - ``pop_in_lanes``
     - none

The SVA checker resynchronizes its key after a break, because ``make test-bond`` loses lanes on purpose. Its keys are 24 bits wide, so it is checked there on real sequence numbers.

Results
-------

.. list-table::
   :header-rows: 1

   * - Task
     - Engine and size
     - Result
   * - ``prove_order``
     - abc pdr, ``order_kept`` alone, ``SKEW`` 1 (0 to 2 words), lane FIFOs of 8 words
     - fails: did not finish within 900 s
   * - ``prove_break``
     - abc pdr, ``break_has_cause`` alone, same size
     - fails: did not finish within 900 s
   * - ``bmc``
     - abc bmc3, every property, ``SKEW`` 8 (0 to 16 words), lane FIFOs of 32 words
     - passes to depth 13 (72 s)
   * - ``cover``
     - smtbmc yices, ``SKEW`` 8, depth 20
     - passes: the switch to two lanes with lane 1 delayed by 8 cycles and lane 0 by none is reached in step 13, and eight words delivered after the switch marker in step 9

On an earlier version of the receiver, which gated the lane FIFO heads with the unregistered lane states and had no warm-up cycles in the wrapper, the same PDR runs proved ``break_has_cause`` in 112 s and ``order_kept`` in about 6.5 minutes, both converged. Those runs do not count for the committed RTL. No unbounded result therefore stands.

Depth is counted in cycles from the reset cycle. The first word leaves two cycles after reset, so depth 13 reaches the switch with the full skew only in its last step, and no word after a fully skewed switch is checked by ``bmc``. The results are for the committed RTL, run on a machine shared with other jobs.

What is not covered
-------------------

- No unbounded proof finished on the committed RTL. The proof tasks are sized for a skew of at most one cycle (two words a lane), and the full range of 16 words a lane is checked only to the bounded depth above.
- Keys are 4 bits, so a fault that drops exactly a multiple of 16 words between two delivered words would pass. The SVA checker in ``make test-bond`` uses 24-bit keys.
- Code errors, lane loss, corrupted markers and hunting after a break are not modelled. The switch from one lane to two is the only lane-set change.
