Formal checks of the retry unit
===============================

We check ``ysl_retry`` with SymbiYosys inside the wrapper ``formal/ysl_retry_formal.sv``. The wrapper drives the unit from a framer model and a receive-check model written from the unit contracts, and holds every property as an immediate assertion. The same properties are written as concurrent SVA in ``dv/sva/ysl_retry_formal_sva.sv``, bound to ``ysl_retry`` for the unit test.

The unit has no size parameters, so it is checked at full size (1,024-entry data store, 64-entry seq table) and the environment is kept small instead. Every flop behind ``ysl_clock_gate`` is moved onto ``clk`` with the gate enable as a clock enable by ``formal/ungate.tcl``, so one solver step is one cycle. This assumes that every gate enable is settled before the rising edge, which holds because every enable is a function of ``clk`` flops and cycle-stable inputs.

``make formal`` runs the tasks below (outside ``make test``). A task that does not finish within 300 s fails.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Result
   * - Stores free only items covered by a valid acknowledgement
     - ``free_in_range``, ``free_covered``, ``free_exact_data``, ``free_exact_bc``, ``free_exact_fct``, ``kept_data``
     - bounded, depth 9
   * - Replay in sequence order after the acknowledged item, whole items, ending on the newest item
     - ``replay_content``, ``replay_order``, ``replay_in_replay``, ``replay_whole_items``, ``replay_complete``
     - bounded, depth 9
   * - At most 63 items outstanding, stores never overfilled, room outputs honoured
     - ``window_reported``, ``window_outstanding``, ``store_pointer``, ``data_in_store``, ``bc_in_store``, ``fct_in_store``, ``room_window``, ``room_data``
     - bounded, depth 9
   * - Feedback taken with the wrong polarity changes nothing
     - ``wrong_pol_acked``, ``wrong_pol_free``, ``wrong_pol_req``, ``wrong_pol_p_tx``
     - bounded, depth 9
   * - With ``rp_ready`` high the replay ends within 6 + 2n + ceil(E/4) cycles (n items, E data entries outstanding at ``rp_start``)
     - ``replay_bounded``
     - bounded, depth 9

The room outputs are registered, so ``room_window`` and ``room_data`` check the flag of the cycle after the one in which the counted items plus ``st_pend_items`` exceed 61, or the counted data entries plus ``st_pend_data`` exceed 884.

Depth is counted in cycles from the reset cycle (``make formal``, task ``bmc``, smtbmc with yices). No property is proved unbounded. The task ``prove`` runs ``abc pdr`` on the same wrapper at full size. It does not finish within 300 s. PDR reaches frame 7, with 5 of the assertion outputs proved and the others still open, and it reports no counterexample. The names of the proved outputs are not recovered from the AIGER model, so no property is listed as proved, and the task counts as a failure of ``make formal``. Depth 10 did not finish within 300 s with yices or boolector, so that run is a failure and is not listed as a result. The task ``cover`` reaches a replay of two items, an ACK during a replay, a replay restart, a wrong-polarity feedback word and an ACK timeout within 16 cycles, which the bounded depth does not reach. The properties are therefore not yet checked on a complete replay by the prover. The SVA versions passed on complete replays in the 16 cases of the retry unit test, built by hand with the checker added. ``make test-retry`` compiles the checker only once ``dv/sva/ysl_retry_formal_sva.sv`` is in ``RETRY_SVA``.

What is assumed
---------------

- Items are started only with room of their kind, at most three are started and not reported, and they are reported in order, up to two in a cycle with at most one frame end and at most one FCT. ``st_pend_items`` is the number started and not reported, and ``st_pend_data`` charges every started data frame its largest size (six entries) less the entries it has written, which is an upper bound as the contract allows.
- A data frame is SDF and one to four data words, and its end entry is written in the cycle it is reported. No other end entry is written in between.
- No item is started during a replay request or a replay, and ``rp_start`` comes only with ``rp_req`` at a frame boundary or inside a replay.
- Feedback is any word in any cycle, at most one a cycle. ``cfg_ack_timeout`` is 2 to 8 cycles. ``link_reset`` can come in any cycle, and the unit, the models and the checks act on it one cycle later, because the unit registers it on entry.

What is not covered
-------------------

- No unbounded proof holds. PDR does not finish in its time limit, k-induction was not run, and the bounded depth does not reach a whole replay.
- The reduced size the requirements allow was not built. The unit has no size parameters, and its pointer and row widths are written for the 1,024-entry store and the 64-row seq table.
- The rule that a data frame of more than four words holds the next start for a cycle, on which the 884-entry limit rests, belongs to txfrm and is not in the framer model.
- ``free_covered`` accepts any word of the right polarity and sequence since link reset. A held word taken after two polarity toggles is valid under the specification and is accepted.
- Frames are at most six entries, a beat with an FCT before a data frame end is not generated, and ``retry_hold`` is free.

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
- Every flop behind ``ysl_clock_gate`` is moved onto ``clk`` with the gate enable as a clock enable by ``formal/ysl_vcbuf_credit_ungate.tcl``, the script of the retry check with this wrapper as its top. ``cg_test_en`` is tied low.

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
