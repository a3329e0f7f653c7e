Retry protocol models
=====================

The go-back-N retry of the link is checked with two Murphi models, run by Rumur. Both use 3-bit sequence numbers (modulo 8) with a window of 3, which keeps the shape of the real arithmetic (modulo 128, window 63, window = modulus / 2 - 1). The first item after link init takes the number after ``INIT_SEQ`` = 5, so every run wraps from 7 to 0. A ghost item number travels with every sequenced word, so the checks can compare what is delivered and freed with what was sent.

``make model`` runs both models through ``models/run_models.sh``. It is not part of ``make test`` or CI. The target installs the Debian package rumur when it is missing. The script generates each verifier with ``rumur --threads 2``, compiles it with ``cc -O2 -mcx16`` and fails on any error it did not expect, on a verifier that does not finish within 300 s, and on a switch it cannot set.

Message model
-------------

``models/ysl_retry_msgs.m`` has two ends. A sends sequenced items to B and B returns ACK and NACK, one word per step. Each direction is an in-order channel of at most two words, and any word can be lost in flight. B can also take the word at the head of its channel as corrupted, and B can see a lane break at any time.

- A data frame is two words (SDF, then EDF with polarity and sequence). Broadcast frames behave exactly like data frames here and are not modelled apart. An FCT is one word. The four items of a run are frame, FCT, frame, frame.
- A sends FULL(``p_tx``, ``snc_tx``) at any step while blocked by the window, and SIF(``p_tx``, ``snc_tx``) at any step while idle at a frame boundary and not blocked.
- The ACK timeout fires at any step while items are outstanding, and the NACK timeout at any step while B is recovering. Both are wider than the real timers, so every timing of the real timers is included.
- Every receive and transmit rule of the specification (Receive check, Retry) is modelled, including the boundary rule of DR-2 and the bad-CRC rules for each word type.

The switch ``CLEAR_ON_POLARITY`` selects the rule that a good-CRC item, FULL or SIF with polarity ``p_rx`` ends recovering before it is judged. The script runs the model both ways.

Pipeline model
--------------

``models/ysl_retry_pipe.m`` is cycle by cycle. One rule is one clock, and its parameters pick what arrives and which timers expire in that cycle. The model holds:

- a data store of 4 entries (an SDF entry and an end entry per frame) and a token store of 2 entries, each with write, free and replay pointers that carry a wrap bit;
- the seq table, 4 entries indexed by sequence modulo 4, each with the item's store and both store write pointers after it;
- the pending-feedback register (newest ACK, newest NACK, and which of the two came first);
- layer 1, which takes one ACK, NACK or ACK timeout per take, checks polarity against ``p_tx`` of that cycle and is busy for the next cycle;
- layer 2, which frees both stores one cycle after layer 1 took the command, with one pointer update per store;
- the sequenced stream of txfrm, one word per cycle, with RETRY first, the DR-2 boundary rule, replay in sequence order through the seq table, an ACK during a replay moving the replay past freed items and a NACK during a replay restarting it;
- the receiver JUDGE with the rule that polarity ``p_rx`` ends recovering.

Feedback arrives in any cycle, up to two words per cycle, so an ACK and a NACK can arrive together and feedback can arrive while layer 1 is busy. The forward link holds one word, which JUDGE takes in the next cycle, corrupted or not. The feedback link holds two words and delivers them after any delay, so all the variation of the round trip sits on the feedback side. The only stall is txfrm waiting for room on the link. The only bypass is that feedback arriving while layer 1 is idle is taken in the same cycle.

The switch ``REPLAY_FROM_TABLE`` selects where a replay takes its first store pointers. The script runs the specified setting, and the other one as a regression of the counterexample below.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Check
     - Model
     - How
   * - B delivers exactly A's items, in order, with no loss or duplication
     - both
     - an accepted item must be the next ghost number, a duplicate must have been delivered, a gap must have a missing item
   * - A store frees only items covered by a valid acknowledgement
     - both
     - ``acked`` never passes what B has delivered, every freed store entry belongs to an item up to ``acked``
   * - At most the window is outstanding
     - both
     - ``snc_tx - acked`` never exceeds 3
   * - The stores hold exactly the outstanding items in order
     - pipeline
     - store contents between free and write pointers, outside the cycle in which a free is due
   * - Replay order equals sequence order
     - pipeline
     - every replayed store entry must belong to the item the seq table walk is on
   * - No feedback lost
     - pipeline
     - every arriving word is written to the pending register, and a newer ACK never replaces one of the same polarity that is ahead of it
   * - A stale word changes nothing
     - both
     - stale words take the branch that changes no state, and the ghost checks above hold on everything delivered after them
   * - Every received sequence lies in a known range
     - both
     - a sequence outside ``snc_rx - 2 .. snc_rx + 3``, or a FULL or SIF behind ``snc_rx``, is an error
   * - No deadlock or livelock
     - both
     - no state without a rule (``--deadlock-detection stuck``), and from every reachable state a state with every item delivered and freed and the receiver not recovering can be reached (Rumur ``liveness``)

Results
-------

Results of ``make model``, two verifier threads.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 10 24

   * - Run
     - Setting
     - States
     - Time
     - Result
   * - msgs_plain
     - receive rules without the polarity rule
     - 15,118,364
     - 224 s
     - liveness violated, as expected (case 1)
   * - msgs_polarity
     - with the polarity rule
     - 14,742,572
     - 222 s
     - pass
   * - pipe
     - as specified
     - 909,482
     - 61 s
     - pass
   * - pipe_free_pointers
     - replay starts from the free pointers
     - 38,214
     - under 1 s
     - counterexample, as expected (case 3)

The two message runs use about three quarters of the five-minute limit, so a slower machine can push them past it. The script then fails them rather than passing.

Counterexamples
---------------

Each case below gives the failing run, the rule that fixed it and a word sequence for a directed test. Sequence numbers are those of the real 7-bit design.

**Case 1, idle livelock without the polarity rule** (message model, ``CLEAR_ON_POLARITY`` false). The plain rules livelock. Once every item is acknowledged, the receiver can be left recovering with ``p_rx`` equal to ``p_tx``: it took an error after the sender's last RETRY, or the sender's RETRY was lost. Valid SIFs do not end recovering, the NACK repeated at each NACK timeout carries the old polarity and is ignored, and the sender has nothing outstanding, so no ACK timeout fires. Only the next new item ends it, and on a quiet link the repeated NACKs feed the NACK escalation counter. Rumur's trace has 40 steps. After three ACK timeouts the receiver sees a lane break just as the sender starts another replay, and the RETRY(1) of that replay is lost. The replayed items arrive as duplicates with polarity ``p_rx``, every item ends up acknowledged, and the receiver stays recovering with ``p_rx`` = ``p_tx`` = 1. The review's case, with the error on an idle link, reaches the same state.

Fix: while recovering, the first good-CRC sequenced item, FULL or SIF with polarity ``p_rx`` ends recovering before it is judged. With it the model passes every check, including liveness.

Directed test, device as receiver, link idle after item 20 with polarity 0:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stimulus
     - Expected
   * - a lane break (or an FCT with bad CRC-8)
     - NACK(0, 20)
   * - RETRY(1) with bad CRC-8
     - nothing, counted
   * - SIF(1, 20) with good CRC-8
     - recovering clears, no NACK at the next NACK timeout
   * - FCT(1, 21)
     - accepted, ACK(1, 21) after ``ACK_DELAY``

Device as sender, idle with ``acked`` = ``snc_tx`` = 20 and ``p_tx`` = 0: NACK(0, 20) gives RETRY(1) and no replayed item. A later SIF carries (1, 20). A second NACK(0, 20) is ignored and counted in FB_IGNORED.

**Case 2, seq table read after the ACK freed the entry** (pipeline model, first run). An ACK freed the item of a replayed frame while that frame was streaming. The seq table entry of the item was dropped with the free, and the next word of the frame read the table to choose its store.

Fix: a replay reads the seq table once, at the first word of an item, and holds the store choice until the item ends. A replayed frame in progress that an ACK frees is finished, not cut off, because cutting it without a RETRY would be a framing error at the receiver. Its store words are still intact because no new item is written during a replay. The replay moves past freed items at the next item boundary.

Directed test, device as sender, far end scripted:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stimulus
     - Expected
   * - far end takes frame 1 (64 data words) and FCT 2 and holds its ACK until the ACK timeout
     - RETRY(1), then SDF and the data of frame 1
   * - ACK(1, 2) while frame 1 is replayed
     - frame 1 ends with EDF(1, 1), FCT 2 is not replayed, the replay ends
   * - next packet
     - new frame with EDF(1, 3)

**Case 3, replay started from free pointers that lag the ACK** (pipeline model, ``REPLAY_FROM_TABLE`` false). Layer 1 took an ACK in the cycle before the frame boundary at which a waiting replay started. Layer 2 moved the free pointers in the same cycle as RETRY, so a replay that took its first pointers from the free pointers read a frame that had just been freed, under the next item's number.

Fix: the replay takes its first store pointers from the seq table entry of ``acked`` (the store pointers after the last acknowledged item), the same entry the free uses, never from free pointers that a free still due will move. Waiting until layer 2 has done every commanded free and then taking the free pointers is an equivalent fix. The model checks only the first.

Directed test, device as sender: send frame 1, FCT 2 and frame 3 and start frame 4, with no ACK from the far end until the ACK timeout has expired during frame 4. Deliver ACK(0, 3) so that layer 1 takes it in each of the last four cycles of frame 4 in turn. Expected every time: EDF(0, 4), RETRY(1), then frame 4 alone with EDF(1, 4), and no word of frame 3.

The message model's first run also stopped, on a range error in the model itself (the replay pointer one past the last item). The range was widened and no protocol rule changed.

Rules for the specification
---------------------------

The models needed these rules. Those already in the interface specification are marked.

- While recovering, a good-CRC sequenced item, FULL or SIF with polarity ``p_rx`` ends recovering and is then judged (in the specification).
- A NACK that is due but not yet sent when recovering ends is withdrawn.
- The merge sends a due NACK ahead of a due ACK. An ACK carries ``p_rx`` and ``snc_rx`` at the time it is sent, also while recovering, when the sender will ignore it.
- When an ACK and a NACK are both held, layer 1 takes the one that arrived first, and an ACK and a NACK in one beat in wire order (in the specification for one beat).
- Layer 1 checks polarity against ``p_tx`` in the cycle it takes the feedback. ``p_tx`` toggles only when RETRY goes out, so a NACK with the old polarity taken between the NACK and the frame boundary merges into the same replay. A NACK taken in the cycle RETRY goes out starts one more replay, which the models show to be harmless.
- The ACK timeout is taken by layer 1 only when layer 1 is idle and no feedback is held, and not while a replay is waiting for its boundary.
- A replay takes its first store pointers from the seq table entry of ``acked``, or from the free pointers once no free is due (case 3).
- A replay reads the seq table once per item and finishes a replayed frame that an ACK frees (case 2).
- The seq table keeps the entry of ``acked`` itself, because the next free and the next replay start read it. After link init the entry of ``snc_tx`` holds zero pointers.
- Every good sequenced item lies in ``snc_rx - 62 .. snc_rx + 63``. The two further gap values of the specification (``snc_rx + 64`` and ``snc_rx + 65``) and a FULL or SIF behind ``snc_rx`` never occurred in the models.

What the models leave out
-------------------------

Both models finish under five minutes only at these sizes:

- Four items per run, fewer than the modulus, so no sequence number is reused within a run. Aliasing is covered by the range check above instead.
- At most two words in flight per direction in the message model. In the pipeline model the forward link holds one word with a fixed delay of one cycle, and the feedback link two words with any delay.
- Frames are two words, and broadcast frames and the broadcast store are not modelled apart. Credit, QoS, lane-set controls, marker beats and link reset are left out.
- The message model does not bound the stores, only the window. The pipeline model does not send FULL, sends SIF only after every item is issued, and has the receiver send an ACK as soon as the feedback link has room.
- The pipeline model replays one word per cycle (the design streams four), takes at most one received word per cycle (JUDGE chaining two items of one beat is not modelled) and does not lose words on the link (loss is covered by the message model).
- The pipeline model uses only the receive rule with the polarity rule.
