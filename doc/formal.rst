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

We check the bond receiver ``ysl_bond_rx`` with SymbiYosys inside the wrapper ``formal/ysl_bond_formal.sv``. The wrapper holds a transmitter model, one queue of line words shared by the two lanes, and the checks. The transmitter sends one-lane beats on lane 0, then the switch marker beat with mask 0011 on both lanes, then two words a lane per beat with marker beats at any beat. The words of a beat sit at one index of the queue on both lanes, and lane 1 carries each data word of a two-lane beat with its key two higher. Each lane sees the words written up to its delay ago, a constant number of cycles that the solver picks from 0 to ``SKEW``. Lanes 2 and 3 stay outside the set and empty. Every data word carries an 8-bit key that counts up from 0 in transmit order.

``SKEW`` is 8. A cycle carries two words a lane after the switch, so the lanes may be skewed by 0 to 16 words, which is the full range of the interface specification. The queue holds 64 words a lane, on the line and in the lane FIFO together.

The clock gate of the assembly buffer is replaced by ``formal/ysl_clock_gate_open.v`` with ``cg_test_en`` tied high, which is exact because the real gate passes the clock whenever ``test_en`` is high. ``read_slang`` turns the ``case`` functions of the receiver (``legal_set``) into ROMs, and ``memory_map -rom-only`` maps them to logic, because an induction step would otherwise start from free ROM contents.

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
   * - The receiver keeps up, so the model never holds more than 64 words of a lane
     - ``queue_room``
     - none, the queue belongs to the model
   * - No pop takes a word that has not reached the lane, and no pop on a lane outside the two
     - ``pop_arrived_0``, ``pop_arrived_1``, ``pop_in_lanes``
     - none

The SVA checker resynchronizes its key after a break, because ``make test-bond`` loses lanes on purpose. Its keys are 24 bits wide.

Method
------

The task ``prove`` runs k-induction (smtbmc with bitwuzla). The properties alone are not inductive, so the wrapper asserts helper invariants over the registers of ``ysl_bond_rx`` and its own state. They are checked in every task like the properties:

- reset: the reset copies are low in the first two cycles and every register holds its reset value when ``rst_n`` rises;
- receiver state: aligned and not hunting, set 0001 or 0011, every registered copy of the set (check, pop, low lane, lane count, beat-mux sources) agrees with ``set_reg``, ``pop_hot_reg`` is ``pop_reg`` one-hot, ``pop_valid_reg`` is a prefix, the bypass copies agree, and a bypass comes with four words and an empty buffer;
- key chain: the buffer slots below ``fill_reg`` and the valid words of the pop stage carry the keys that follow the last word out, and the first word not yet popped on lane 0 carries the key after those;
- queue: the words between the lane-0 read pointer and the write pointer form one well-formed stream (whole beats, keys and marker counts in sequence, one-lane words before the switch marker and two-lane words from it on), and the transmitter state continues its last word;
- lanes in step: on two lanes both read pointers and both pops are equal and the next word is the first of a beat, on one lane lane 1 waits at the switch marker and pops nothing;
- skew: the write pointer moves by at most four words a cycle, and a marker that waits for its partner has been on its lane for no more cycles than the skew allows.

The unbounded task assumes that the transmitter waits while the model holds 64 words of a lane (``BOND_FORMAL_QUEUE_LIMIT``), in place of the ``queue_room`` assertion. A bound on how far the receiver may fall behind would be needed to prove the room itself, and it is not written yet. The tasks ``bmc`` and ``cover`` keep ``queue_room`` as an assertion.

Results
-------

Run times are wall-clock times on a machine shared with other jobs (load average about 25 on eight cores).

.. list-table::
   :header-rows: 1

   * - Task
     - Engine and size
     - Result
   * - ``prove``
     - smtbmc bitwuzla, k-induction, ``SKEW`` 8, queue of 64 words
     - fails: the base case passes and the induction step does not finish within 480 s
   * - ``bmc``
     - smtbmc bitwuzla, depth 9, every property and helper invariant, same size
     - passes to depth 9 (133 s in ``make -j4 formal``)
   * - ``cover``
     - smtbmc bitwuzla, depth 12, the switch to two lanes with either lane delayed by two cycles
     - passes, all three reached by step 10 (377 s in the first ``make -j4 formal`` run), and fails on the 480 s limit in the second

The task ``prove`` was also run by hand with no time limit: with induction lengths 1 and 2, with yices, boolector and bitwuzla, and with a queue of 32 words. Every base case passed, and no induction step finished within ten minutes. Earlier runs of the same task found counterexamples to induction, and each one led to one of the invariants above, the last of them the rule that on two lanes the next word is the first of a beat. A run of ``bmc`` by hand without a time limit passed depth 10 after 5 min 50 s and did not finish depth 11 in the next 7 minutes.

Depth is counted in cycles from the reset cycle, and the transmitter sends its first word in cycle 4.

What is not covered
-------------------

- No unbounded proof of deskew finished. The induction step found no counterexample to the final invariants, but it did not finish within its limit, so ``order_kept`` and ``break_has_cause`` stand as bounded results of depth 10 only. At that depth a switch to two lanes is reached only with small lane delays, so the full skew range is not checked.
- The unbounded task restricts the transmitter to 64 words a lane in flight and queued, and ``queue_room`` is checked only to the bounded depth.
- Keys are 8 bits, so a fault that drops exactly a multiple of 256 words between two delivered words would pass. The SVA checker in ``make test-bond`` uses 24-bit keys.
- Code errors, lane loss, corrupted markers and hunting after a break are not modelled. The switch from one lane to two is the only lane-set change, and the receiver starts aligned on lane 0 alone.

Receive credit
==============

We check ``ysl_vcbuf_rx`` inside ``formal/ysl_vcbuf_credit_formal.sv`` at full size: eight channels with 512-word buffers and tokens of 64 words. The unit has no size parameters, so nothing is reduced in the unit itself. Two parts of the environment are abstracted:

- The four RAM banks are replaced by ``formal/ysl_vcbuf_credit_ram.v``, whose read data the solver picks in every cycle. The credit logic never reads the words, and the words fetched for the AXI side only decide how many leave in each beat, so a proof over any read data covers the real contents.
- Every flop behind ``ysl_clock_gate`` is moved onto ``clk`` with the gate enable as a clock enable by ``formal/ungate.tcl``, the script of the retry check. ``cg_test_en`` is tied low.

The checks count only what is seen at the ports and at the RAM pins:

- the balance of a channel is the credit it granted (64 words for each ``fct_sent``) less the words written to its RAM rows, and a link reset clears it;
- the stored count of a channel is the words written to its RAM rows less the words delivered on ``m_axis`` (two per beat when ``tkeep[4]`` is set, one otherwise).

A token sent in cycle *s* covers the words checked in *s* + 1, which reach the RAM pins in *s* + 2. A pin write that was checked during a link reset rewrites the last word of a cut packet and is not counted.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - No channel writes a word beyond the credit it granted
     - ``within_credit``
   * - The words written for a channel are exactly the words offered within its credit, so a word inside the credit is never refused
     - ``written_as_offered``
   * - The words a channel holds plus the credit it has outstanding never exceed its 512 words
     - ``space_covers_credit``

All three are written again as concurrent SVA in ``dv/sva/ysl_vcbuf_credit_sva.sv``, bound to ``ysl_vcbuf_rx`` by ``dv/sva/bind_vcbuf_credit.sv``. With both files added to ``VCBUF_SVA`` on the make command line, the 11 runs of ``make test-vcbuf`` pass with the checker compiled in. ``mk/unit_vcbuf.mk`` does not list the files yet.

The k-induction needs helper invariants, asserted in every task like the properties: the unit's free space, outstanding credit, RAM count, words in flight to the pins and words held in the output ring add up to 512, the ring count equals the words landed plus the words in the two fetch stages, the output register holds as many words as its ``tkeep`` shows, a token request is high only with a token of free space, the registered copies of the link reset and of the two-channel flag agree, and the unit's counts equal the ghost counts.

What is assumed
---------------

- txfrm sends a token only for a channel whose ``fct_req`` it saw high in the cycle before, never for the same channel in two cycles in a row, and nothing while the unit is in reset.
- rxchk writes at most two channels in one cycle. The words, tags and cycles of the writes are otherwise free, including words beyond credit and words during a link reset.
- A link reset lasts 16 cycles and may start in any cycle after the previous one ends. ``link_up`` and ``m_axis_tready`` are free.

Results
-------

.. list-table::
   :header-rows: 1

   * - Task
     - Engine and size
     - Result
   * - ``prove``
     - smtbmc bitwuzla, k-induction of length 1, full size
     - passes when run alone (353 s). It did not finish within the limit in either ``make -j4 formal`` run (480 s, then 600 s)
   * - ``bmc``
     - smtbmc bitwuzla, depth 10
     - passes to depth 10 (252 s in the second ``make -j4 formal`` run). A depth of 12 did not finish within 480 s
   * - ``cover``
     - smtbmc bitwuzla, depth 12
     - passes: a refusal beyond credit and a write on a fresh token are reached (104 s alone, 222 s in ``make -j4 formal``)

A copy of ``ysl_vcbuf_rx`` with the credit compare changed from ``offset < slot_credit[1:0]`` to ``<=`` fails ``within_credit`` and ``written_as_offered`` in the ``bmc`` task at step 5. The copy was made for that run only and is not kept.

What is not covered
-------------------

- The broadcast FIFO and its credit (``ysl_vcbuf_bc``) are not in the wrapper.
- A channel's buffer is not filled to 512 words within the bounded depths, so the full-buffer states are covered by the induction only.
- The token request timing is assumed from the contract, so a txfrm that sends tokens on stale requests is outside the proof.

Running the tasks
=================

``make formal`` runs every task of the three checks, each as a make target of its own (``formal-retry-bmc``, ``formal-bond-prove``, ``formal-credit-cover`` and so on), so ``make -j4 formal`` runs four at a time. ``formal-retry``, ``formal-bond`` and ``formal-credit`` run the tasks of one check. A task fails when sby does not finish within its limit or its log does not report PASS. The limits are 300 s for the retry tasks (``FORMAL_LIMIT``), 480 s for the bonding tasks (``BOND_FORMAL_LIMIT``) and 600 s for the credit tasks (``CREDIT_FORMAL_LIMIT``). The four longest tasks start first. Logs are written to ``build/formal/<check>_<task>.log``.

Two runs of ``make -j4 formal`` were made on a machine shared with other jobs (load average 20 to 28 on eight cores). Both failed, and they took 13 min 1 s and 13 min 32 s against the aim of about 10 minutes. In the second run, with the settings above, ``retry bmc``, ``bond bmc``, ``credit bmc`` and ``credit cover`` passed, and ``retry prove``, ``retry cover``, ``bond prove``, ``bond cover`` and ``credit prove`` failed on their time limits. ``make formal`` therefore fails.
