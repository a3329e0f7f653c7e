Yonne-SLC interface specification
=================================

Yonne-SLC joins eight AXI4-Stream virtual channels and one broadcast channel in each direction to one, two or four PHY lanes. The far end is another Yonne-SLC. Packets are cut into data frames of up to 64 words, each frame carries a sequence number and a CRC-16, and the sender keeps every frame until the receiver acknowledges it. A receiver that sees an error asks for a replay of everything after the last good item (go-back-N). Each receive buffer grants the sender credit in tokens, so no buffer overflows. When traffic falls, lanes go to standby and their PHYs power down.

This document gives what is seen at the ports, on the line and in the registers. Codes, widths and field positions are also in ``rtl/ysl_defs.vh`` and the register offsets in ``include/ysl_regs.h``. Where the two disagree, this document decides.

We write words as 32-bit values whose byte 0 is bits [7:0]. A beat is four words. Sequence arithmetic is modulo 128.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``clk``, 96 MHz
     - ``rst_n``
     - AXI, APB, every unit except the lane clock sides
   * - lane TX
     - ``tx_lane_clk``, line rate / 80, shared by all lanes
     - ``tx_lane_rst_n``
     - read side of the four lane TX FIFOs, FILL insertion, PHY TX registers
   * - lane RX *i*
     - ``rx_lane_clk[i]``, recovered by the PHY
     - ``rx_lane_rst_n[i]``
     - word alignment, lane word removal, write side of the lane's clock-compensation FIFO

Every reset is active low and synchronous to its own clock, and must be held for at least 8 cycles of that clock, which must run meanwhile. The recovered clock of a lane in standby or without signal may stop.

Each reset port is registered once in its own clock, and the logic of the domain acts on registered copies of that flop, so a domain follows its reset port two cycles late. We number the cycles of the domain's own clock: the port is first seen low in cycle *a* and first seen high again in cycle *r*. The domain is then in reset from cycle *a* + 2 to cycle *r* + 1, and cycle *r* + 2 is its first cycle of normal operation.

No port accepts or presents a transfer while the logic behind it is in reset. The flops that drive the ports below are reset one cycle ahead of the logic, so in every cycle in which their domain is in reset:

.. list-table::
   :header-rows: 1

   * - Domain
     - Ports
   * - core
     - ``s_axis_tready``, ``m_axis_tvalid``, ``s_bc_tready``, ``m_bc_tvalid``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` low, ``phy_powerdown`` high
   * - lane TX
     - ``phy_tx_data`` and ``phy_tx_k`` zero

In cycles *a* and *a* + 1 these ports still act as before the reset, and a transfer that completes in them completes normally. They can be active again from cycle *r* + 2.

What a reset of one domain alone does:

- ``rst_n`` resets the whole core domain. The link is lost, so the far end does its own link reset (see `Link reset`_). An APB access whose setup cycle is cycle *r* or later completes after its one wait state, and one set up in cycle *r* reads the reset values. An access set up in cycles *a* to *r* - 1 is held with ``s_apb_pready`` low and completes in cycle *r* + 3, and if it is a write, the write is applied then.
- ``tx_lane_rst_n`` resets the TX side of all four lanes. Both sides of every lane TX FIFO are flushed. The core side sees its lanes as not ready, so they leave ACTIVE and send INIT1 when the reset ends, and the far end then leaves ACTIVE too. Zero words that reach the far end before that are data words outside a frame, which retry absorbs. The link itself survives if a lane reaches ACTIVE again within the wake timeout, otherwise a link reset follows.
- ``rx_lane_rst_n[i]`` resets the RX side of lane *i*. Both sides of its clock-compensation FIFO are flushed and lane *i* leaves ACTIVE (a lane loss, see `Lane loss and failover`_).

Frames lost through a lane reset are recovered by retry, so no channel loses or reorders a packet through a lane-domain reset.

Ports
-----

Channel *c* of a flattened vector sits in bits [c*W +: W], and lane *i* likewise.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
     - core clock and reset
   * - ``tx_lane_clk``, ``tx_lane_rst_n``
     - in
     - 1
     -
     - lane TX clock and reset
   * - ``rx_lane_clk``, ``rx_lane_rst_n``
     - in
     - 4
     -
     - recovered clock and reset per lane
   * - ``cg_test_en``
     - in
     - 1
     - static
     - forces every clock gate open for scan, and must be low in operation
   * - ``s_apb_paddr``
     - in
     - 12
     - clk
     - byte address
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - clk
     - APB4 control
   * - ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 32, 4, 3
     - clk
     - write data, byte strobes, protection (ignored)
   * - ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 32, 1, 1
     - clk
     - read data, ready, error
   * - ``irq``
     - out
     - 1
     - clk
     - level interrupt
   * - ``s_axis_tdata``, ``s_axis_tkeep``
     - in
     - 8x64, 8x8
     - clk
     - transmit channels
   * - ``s_axis_tlast``, ``s_axis_tuser``, ``s_axis_tvalid``
     - in
     - 8
     - clk
     - packet end, error end, valid
   * - ``s_axis_tready``
     - out
     - 8
     - clk
     - ready
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - 8x64, 8x8
     - clk
     - receive channels
   * - ``m_axis_tlast``, ``m_axis_tuser``, ``m_axis_tvalid``
     - out
     - 8
     - clk
     - packet end, error end, valid
   * - ``m_axis_tready``
     - in
     - 8
     - clk
     - ready
   * - ``s_bc_tdata``, ``s_bc_tvalid``, ``s_bc_tready``
     - in, in, out
     - 64, 1, 1
     - clk
     - broadcast messages to send
   * - ``m_bc_tdata``, ``m_bc_tvalid``, ``m_bc_tready``
     - out, out, in
     - 64, 1, 1
     - clk
     - broadcast messages received
   * - ``phy_tx_data``, ``phy_tx_k``
     - out
     - 4x64, 4x8
     - tx_lane_clk
     - two words per lane clock and their per-byte K flags, bits [31:0] (byte 0) first on the line
   * - ``phy_rx_data``, ``phy_rx_k``, ``phy_rx_err``
     - in
     - 4x64, 4x8, 4x8
     - rx_lane_clk[i]
     - eight received bytes, K flags and code-error flags, bits [7:0] first on the line
   * - ``phy_powerdown``
     - out
     - 4
     - clk
     - PHY lane powered down
   * - ``phy_ready``, ``phy_sigdet``
     - in
     - 4
     - async
     - PHY lane ready, signal detected (synchronized inside)

AXI4-Stream channels
--------------------

A channel carries packets of 1 to any number of bytes. Every beat except the last carries eight bytes, and ``s_axis_tkeep`` is ignored on those beats. On the ``tlast`` beat, ``tkeep`` must be contiguous from byte 0 and not zero (0x01, 0x03, ..., 0xFF). ``tuser`` on the ``tlast`` beat marks an error end, which is carried to the far end and delivered on ``m_axis_tuser`` with that packet's last beat. ``tuser`` on other beats is ignored.

A ``tlast`` beat with any other ``tkeep`` is a bad TKEEP. The packet ends there with all eight bytes valid and an error end, and ``IRQ_STATUS.BAD_TKEEP`` is set.

Each 64-bit beat becomes two line words, bytes 0 to 3 in the first and 4 to 7 in the second. A last beat with ``tkeep`` of 0x0F or less becomes one word. On receive, words are paired from the start of each packet. The delivered last beat has ``tkeep`` contiguous from byte 0 covering exactly the packet's bytes, so a packet is delivered with the same length and bytes it was sent with.

The receive side presents a beat that is not the packet's last only once the first word of the next beat is in the receive buffer. A packet cut by a link reset therefore ends on a beat that is still held, which is delivered with ``m_axis_tlast`` and ``m_axis_tuser`` set.

``s_axis_tready`` comes from a register and is decided a cycle ahead, so it is low while fewer than two words of the channel's 128-word transmit buffer are free, and may also drop for a cycle while the channel's staging register drains into the buffer. Every input of a channel is registered before it is decoded, so a beat reaches the staging register one cycle after it is taken. After a cycle in which ``s_axis_tready`` was high it may also drop for a cycle while fewer than four words are free, because the beat of that cycle is not yet counted. ``IRQ_STATUS.BAD_TKEEP`` is set at the end of the second cycle after the beat is taken, so ``irq`` rises in the fourth. The receive buffer holds 512 words per channel.

Broadcast messages are 64 bits. Up to 16 wait in the transmit FIFO and up to 16 in the receive FIFO. A broadcast is never dropped while the link stays up. Messages in flight at a link reset may be lost, but are never reordered or doubled.

Line words
----------

A line word is 32 bits with one K flag per byte. A data word has K flags 0000. A control word has a K symbol in byte 0 and K flags 0001. No other K flag pattern is legal. Byte 0 goes first on the line.

.. list-table::
   :header-rows: 1

   * - Byte 0
     - Class
     - Byte 1
     - Byte 2
     - Byte 3
   * - 0xBC (K28.5)
     - lane word
     - type
     - flags
     - lane number
   * - 0x3C (K28.1)
     - lane marker
     - {0xA, new lane mask}
     - marker count
     - inverse of byte 1
   * - 0x1C (K28.0)
     - SDF, SBF, EOP, NULL
     - type
     - argument
     - 0x00
   * - 0xFB (K27.7)
     - EDF
     - {polarity, sequence}
     - CRC-16 [15:8]
     - CRC-16 [7:0]
   * - 0xFD (K29.7)
     - EBF
     - {polarity, sequence}
     - CRC-16 [15:8]
     - CRC-16 [7:0]
   * - 0x5C (K28.2)
     - single-word control
     - {type, argument}
     - {polarity, sequence}
     - CRC-8

K28.0 words:

.. list-table::
   :header-rows: 1

   * - Word
     - Byte 1
     - Byte 2
   * - NULL (beat pad)
     - 0x00
     - 0x00
   * - SDF (start of data frame)
     - 0x01
     - channel 0 to 7
   * - SBF (start of broadcast frame)
     - 0x02
     - 0x00
   * - EOP (end of packet)
     - 0x03
     - bit 7 error end, bits 2:0 valid bytes of the preceding word (1 to 4)

Single-word controls (byte 1 is {type[3:0], argument[3:0]}):

.. list-table::
   :header-rows: 1

   * - Type
     - Word
     - Argument
     - Byte 2
   * - 0x1
     - SIF (start of idle frame)
     - 0
     - {``p_tx``, ``snc_tx``}
   * - 0x2
     - ACK
     - 0
     - {``p_rx``, ``snc_rx``}
   * - 0x3
     - NACK
     - 0
     - {old ``p_rx``, ``snc_rx``}
   * - 0x4
     - FULL
     - 0
     - {``p_tx``, ``snc_tx``}
   * - 0x5
     - RETRY
     - 0
     - {new ``p_tx``, 0}
   * - 0x6
     - FCT (flow-control token)
     - channel 0 to 7, or 8 for broadcast
     - {``p_tx``, sequence}
   * - 0x8
     - LREQ (lane-set request)
     - requested lane mask
     - 0x00
   * - 0x9
     - LACK (lane-set acknowledge)
     - agreed lane mask
     - 0x00
   * - 0xA
     - LFAIL (lane failed)
     - surviving lane mask
     - 0x00

Lane words (byte 1) are FILL (0x00), INIT1 (0x11), INIT2 (0x12), INIT3 (0x13) and STANDBY (0x20). Byte 2 of FILL and STANDBY is zero. Byte 2 of an INIT word carries three flags of the sending end and lane, and its other bits are zero:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Value
   * - 0
     - fresh
     - 1 from the start of a link reset of the sending end until its link is up
   * - 1
     - generation
     - toggles at the start of every link reset of the sending end, 0 after ``rst_n``
   * - 2
     - echo
     - the generation of the last INIT word the sending lane received

`Link reset`_ gives their use. Lane words never leave ``ysl_lane``, and lane markers never leave ``ysl_bond``.

A word with a code error on any byte, a K flag pattern other than 0000 or 0001, an unknown K symbol or an unknown type is an invalid word.

CRC
---

CRC-16 is CRC-16/CCITT: polynomial 0x1021, initial value 0xFFFF, most significant bit first, no reflection and no final inversion. It covers every byte of the frame's words from SDF (or SBF) up to and including bytes 0 and 1 of EDF (or EBF), in line order. Single-word controls and NULL pads may sit between any two words of a frame, and neither is covered. The check value of the ASCII string "123456789" is 0x29B1.

CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07), initial value 0xFF, most significant bit first, no reflection and no final inversion. It covers byte 1 and then byte 2 of a single-word control. The check value of "123456789" is 0xFB.

Frames
------

A data frame is SDF, 1 to 64 data words of one channel, and EDF. Each data word that ends a packet is followed at once by an EOP word inside the same frame. A frame may end a packet and begin the next anywhere inside it. EOP words are covered by the CRC but are not data words and take no credit.

A broadcast frame is SBF, the message as two data words (bits [31:0] first) and EBF.

An idle frame is SIF followed by three data words from the LFSR x^32 + x^22 + x^2 + x + 1 (seed 0xACE12468). The receiver ignores their values.

Single-word controls may sit between any two words of a frame or outside frames. A data word outside a frame (other than the three words after a SIF) is a framing error. So is an SDF or SBF inside an open frame, an EDF or EBF with no open frame or of the wrong kind, an EOP that does not follow a data word, a data frame with more than 64 data words and a broadcast frame with other than two.

Data frames, broadcast frames and FCTs are the sequenced items. Each new item takes the next sequence number in the wire order of the word that carries it (EDF, EBF or FCT). The first item after link initialization is number 1.

Beats and lanes
---------------

The transmitter forms beats of four words, padding with NULL, and keeps three rules:

- a beat holds at most one CRC-8 word (SIF, ACK, NACK, FULL, RETRY, FCT, LREQ, LACK, LFAIL);
- a beat holds at most one frame end (EDF or EBF);
- when the beat rather than the lanes limits the rate, at least one beat in every 512 is left empty, with no word to any lane. A marker beat does not count.

A Yonne-SLC transmitter never breaks these rules. A receiver takes a beat that breaks them in extra cycles (a beat with four CRC-8 words takes four), so such beats, when they come faster than the receiver takes them, lose words. Retry recovers those as after a line error.

With *N* lanes active (1, 2 or 4, in lane-number order), the *j*-th active lane carries words *j*·4/*N* to (*j*+1)·4/*N*-1 of every beat. A marker beat puts exactly one lane marker on every lane of the old and new lane sets, carrying the new mask. The marker count in byte 2 increments by one per marker beat. The transmitter sends a marker beat:

- at every lane-set switch;
- before each RETRY and before each idle frame;
- at least once every 256 beats while beats are being sent.

The receiver deskews on markers. It covers a skew between lanes of up to 16 words per lane. The transmitter sends a marker beat that adds lanes to the set only once the lanes of the current set have nothing queued, so its markers leave the old and new lanes together and the receiver sees only the line skew. When a marker is out of line with the others it realigns on the next marker beat, and meanwhile drops the words it cannot place and reports a break to the receive check, which treats it as an error. A marker that waits for the markers of other lanes is given up once 24 words have been dropped on one of those lanes, or after 100 core cycles while the receiver realigns. Both bounds exceed the skew, and they leave the lanes that hold their markers room for the next marker beat. So one corrupted FILL that enters a lane as an extra word costs at most one replay, which is itself preceded by a marker beat.

With one lane active the receiver passes the lane's words on in beats of four, and passes a shorter beat (padded with NULL) after the lane has delivered nothing for two cycles.

Each lane's TX side sends FILL whenever its FIFO is empty, and its RX side deletes every word whose byte 0 is K28.5 with K flags 0001. FILL never reaches the core, so each lane's word stream at the receiver is exactly what the transmitter wrote to it.

Receive check
-------------

The receiver keeps ``snc_rx`` (last accepted sequence number), ``p_rx`` (polarity) and a recovering flag. After link initialization they are 0, 0 and clear.

Each sequenced item whose CRC is good is judged in wire order:

.. list-table::
   :header-rows: 1

   * - Item
     - Verdict
     - Effect
   * - polarity differs from ``p_rx``
     - stale
     - dropped, nothing changes
   * - sequence ``snc_rx`` + 1
     - accepted
     - delivered, ``snc_rx`` advances, recovering clears
   * - sequence ``snc_rx`` - 62 to ``snc_rx``
     - duplicate
     - dropped, an ACK becomes due
   * - sequence ``snc_rx`` + 2 to ``snc_rx`` + 65
     - gap
     - error

A FULL or SIF with good CRC is valid when its polarity is ``p_rx`` and its sequence is ``snc_rx``, and is a gap when its polarity is ``p_rx`` and its sequence lies ahead of ``snc_rx``. Other FULL or SIF words are ignored. A valid FULL makes an ACK due at once.

While recovering, the first good-CRC sequenced item, FULL or SIF whose polarity is ``p_rx`` proves that the sender has taken the NACK. Recovering is cleared first and the word is then judged as above, so a gap in it causes a fresh NACK. This covers a lost RETRY.

An error is a bad CRC on a frame or a sequenced control, a framing error, an invalid word inside a frame, a gap or a break from the lanes. An error while not recovering sends NACK(``p_rx``, ``snc_rx``), toggles ``p_rx`` and sets recovering. Errors while recovering send nothing, and a NACK that has not been sent when recovering ends is withdrawn. If recovering lasts longer than ``NACK_TIMEOUT`` cycles, the same NACK (with the old polarity) is sent again and the timer restarts. The same NACK is also sent again, and the timer restarts, when this end's transmitter sends the marker beat that switches it to a new lane set, planned or after a failover. A NACK sent just before a lane loss reaches a far receiver that is realigning and is lost there, and without the repeat both directions would wait for the ACK timeout. A NACK lost in any other way, because a word error hit it or because a corrupted lane marker left the far receiver realigning when it arrived, is repeated only after ``NACK_TIMEOUT``, and the far end's ACK timeout may start the replay first. With the two timeouts equal, the ACK timeout normally comes first, because the far end's timer already runs from the last acknowledgement it took. A RETRY with good CRC sets ``p_rx`` to its polarity and clears recovering. Any word of the RETRY type discards an open frame, even before its CRC-8 is known. A bad CRC-8 on ACK, NACK, FULL, RETRY, SIF or a lane-set control is counted and otherwise ignored. An invalid word outside a frame is ignored, and a code error in it shows only in ``LANE_CODE_ERR``. Inside a frame it damages the frame, which counts once in ``CRC_ERR``. An EOP word whose valid-byte count is outside 1 to 4 is an invalid word.

When a lane of the set is lost and another lane of the set survives, the first replayed frame is delivered at most 1,000 core cycles after the lane leaves ACTIVE, at a 1 µs round trip with lanes at 6.25 Gb/s. Each receiver breaks and sends its NACK, and sends it again after the failover marker of its own transmitter. The bound is the sum of these parts, taken for a two-lane set that keeps one lane.

.. list-table::
   :header-rows: 1

   * - Part
     - Core cycles
   * - detection: the lane leaves ACTIVE (up to 63 cycles when the recovered clock stops), then lane, bond and receive check until the NACK is due
     - 85
   * - next marker: the transmitter finishes its frame (at most 76 words, 47 cycles on one lane) and the lane TX FIFO drains
     - 65
   * - NACK placed after the marker
     - 5
   * - NACK across: half the round trip and the far receive pipeline
     - 65
   * - far end: the replay waits for its own frame boundary and failover marker, then starts
     - 62
   * - replay: RETRY and the replayed frame back, half the round trip, 47 cycles of frame on one lane and the receive pipeline
     - 115
   * - commit of the frame to its receive buffer
     - 10
   * - total
     - 407

The longest time without a delivery measured in ``lane_rx_reset_mid_traffic`` (``make test-link``) is 320 to 500 core cycles, counted from the last delivery before the loss. When every lane of the set is lost, the lanes must be initialized again first, which adds about 200 cycles. ``lane_tx_reset_mid_traffic`` measures 660 and 760 core cycles for that case.

ACKs are cumulative and coalesced. An ACK becomes due when a data or broadcast frame is accepted, when a duplicate arrives, when a valid FULL arrives, or when an accepted FCT has waited ``ACK_DELAY`` cycles with no ACK sent. It is sent at the next free CRC-8 slot and carries the values of ``snc_rx`` and ``p_rx`` at that time, so several items cost one ACK.

Words of a data frame are written to the channel's receive buffer only after the frame has been judged. An accepted frame is delivered whole. A stale, duplicate or damaged frame writes nothing and takes no credit, so it can never disturb the frame after it, even on the same channel.

Retry
-----

The sender keeps ``snc_tx`` (last assigned sequence number), ``p_tx`` and ``acked`` (last acknowledged). At most 63 items are outstanding (``snc_tx`` - ``acked`` never exceeds 63). Every item stays in the retry stores until a valid acknowledgement covers it. The data store holds 1,024 words, the broadcast store 16 messages and the token store 64 FCTs.

Feedback is checked when the acknowledgement control takes it, against ``p_tx`` at that cycle:

- ACK(p, s) with p equal to ``p_tx`` and s in ``acked`` to ``snc_tx`` frees every item up to s.
- NACK(p, s) under the same test first acts as ACK(p, s), then starts a replay.
- If items are outstanding and ``acked`` has not moved for ``ACK_TIMEOUT`` cycles, the sender acts as on NACK(``p_tx``, ``acked``). The timer restarts when ``acked`` moves or a replay starts, and it takes the value of ``ACK_TIMEOUT`` when it restarts, so a new value applies from the next restart.
- Any other feedback is ignored and counted.

Feedback that arrives while the control is busy is held (the newest ACK and the newest NACK), so none is lost. When both are held, the one that arrived first is taken first, and an ACK and a NACK in one beat are taken in wire order. The ACK timeout is taken only when no feedback is held and no replay is waiting for its frame boundary.

A replay starts at the next frame boundary of the outgoing stream. A new frame that is half sent is finished with the old polarity and its number, so the receiver drops it as stale and the replay includes it. A replayed frame that is half sent when a new replay starts is cut off at once. Then ``p_tx`` toggles, a marker beat and RETRY(``p_tx``) go out first, and the items after s up to ``snc_tx`` follow in sequence order with the new polarity and their old numbers. Replayed frames are not charged against credit again. New items wait until the replay is done. An ACK that arrives during a replay frees items and moves the replay past anything it freed, at the next item boundary. A replayed frame already started is finished even if the ACK frees it, because cutting it without a RETRY would be a framing error at the receiver. A NACK during a replay restarts it.

The sender starts a new item only if, counting the items and data-store entries it has started and not yet stored, at most 61 items are outstanding and its store keeps room for one more item of the largest size (a data frame takes at most 130 entries). A broadcast frame needs room in the 16-message broadcast store in the same way. When the next item cannot start for one of these reasons (a full broadcast store included) and every started item has been sent, the sender sends FULL(``p_tx``, ``snc_tx``) once, and again every ``FULL_TIMEOUT`` cycles while still blocked. FULL therefore carries the newest sequence number and, with a full window, comes with 61 to 63 items outstanding. No FULL is sent during a replay, and the FULL timer restarts when a replay ends.

Credit
------

Each receive buffer grants credit in tokens. A data FCT grants 64 words of channel space and a broadcast FCT grants 8 messages. A receive buffer requests a token whenever its free space minus the credit it has granted and not yet received reaches one token. After link initialization every buffer therefore grants all its free space (eight data tokens per empty channel, two broadcast tokens). A received word holds its space until it leaves on the AXI port, so words waiting in the output stage of a channel count against its free space. FCTs are sequenced items, so a lost FCT is replayed and a duplicate is dropped by its number.

Credit counts data words, not EOP words. The sender starts a new data frame on a channel only when the far-end credit covers the frame's data words, and the frame length is the smallest of 64, the words waiting in the buffer and the credit. A broadcast frame needs one message of broadcast credit.

A data frame that is accepted but would write beyond the credit its channel granted is a flow-control error. The words beyond credit are never written. The error is counted in ``FLOW_ERR`` and, with ``CTRL.ESC_EN`` set, takes the link through a link reset.

Transmit order
--------------

The transmitter merges single-word controls into the outgoing stream by priority: RETRY, NACK, ACK, FULL, lane-set controls (LREQ, LACK, LFAIL), then the sequenced stream. A beat holds one CRC-8 word, so an ACK, FULL or lane-set control gives way once, for one beat, to an FCT or SIF that is about to leave with more words behind it. RETRY and NACK never give way. At each frame boundary the sequenced stream takes FCTs first (lowest channel first, broadcast last), then a broadcast frame, then a data frame of the channel granted by QoS. FCTs and broadcast frames are outside QoS. After an FCT, a broadcast or data frame that can start goes before the next FCT while at most two FCTs wait. With more waiting, FCTs go back to back. Two FCTs cannot share a beat, so each back-to-back pair costs three NULL words.

A channel is ready for a data frame when its buffer holds 64 words, or a packet end, or has not been empty for ``TX_WAIT`` cycles, and its far-end credit is not zero.

After the last sequenced item, when nothing more is queued and the link is up, the transmitter sends one idle frame and then one more every ``IDLE_INTERVAL`` cycles while nothing else is sent. It never streams idle frames.

QoS
---

The schedule has 64 slots. The slot advances every ``SLOT_LEN`` cycles and wraps after slot 63. Channel *c* may start a data frame in slot *t* only when bit *t* of its schedule mask is set. A data frame never starts in a slot that bars its channel. A decision made earlier is checked again when the frame starts, and is dropped without any credit update if the slot now bars the channel.

Each channel has a reservation credit in units of 1/64 frame. Every time a data frame starts, every channel adds its reservation (0 to 64) to its credit and the sending channel subtracts 64. Credits saturate at plus and minus ``CREDIT_LIMIT`` once, after both the add and the sender's subtract. Broadcast frames, FCTs and replayed frames do not change them. After ``rst_n`` or a link reset every credit is zero and round robin starts with channel 0.

The arbiter works on registered copies of its registers. A write to ``SCHED_LO``, ``SCHED_HI`` or the ``PRIORITY`` field governs every data frame that starts four or more cycles after the APB access completes, and a frame that starts earlier follows the old value. A write to ``RESERVATION`` or ``CREDIT_LIMIT`` governs the credit update of every data frame that starts four or more cycles after the access, and an earlier frame may be counted with either value. A new ``SLOT_LEN`` applies from the first slot that begins three or more cycles after the access, and the slot in progress keeps its length.

Among the channels that are ready and allowed in the current slot, the next data frame goes to the channel that wins on the first of these keys that differs:

#. reservation credit not below zero wins over below zero;
#. higher priority (0 to 15) wins;
#. higher reservation credit wins;
#. round robin: the first channel after the one that sent the last data frame, in rising channel order, wrapping after 7.

With every channel saturated and reservations summing to 64, each channel's share of data frames then tracks its reservation, and spare bandwidth goes by priority.

Lanes
-----

Each lane has the states OFF, ALIGN, INIT1, INIT2, INIT3, ACTIVE, STANDBY and WAKE (codes in ``ysl_defs.vh``). A lane that is enabled and whose PHY is ready goes to ALIGN and sends INIT1. Its receiver finds the word boundary from the K flags (a K flag marks byte 0 of a control word), locks after four control words in a row at one offset and drops lock after four control words in a row at another offset. Then:

- INIT1: sends INIT1. On receiving two INIT words in a row, it goes to INIT2.
- INIT2: sends INIT2. On receiving INIT2 or INIT3, it goes to INIT3.
- INIT3: sends INIT3. Once it has sent at least eight INIT3 words and received INIT3 (or any word that is not INIT1 or INIT2 after an INIT3), it goes to ACTIVE.
- A lane that stays in INIT1 to INIT3 for longer than 4,096 core cycles goes back to ALIGN.

While its end is in a link reset (its own fresh flag is set), a lane counts an INIT word in the steps above only when the echo bit of the word equals the end's new generation, and it forgets every INIT word it received before the link reset started. INIT words that the far end sent before it received this end's new generation are still on the line when the reset starts, and they would otherwise bring the lane to ACTIVE before the far end has answered the reset.

A lane leaves ACTIVE, counts the event and goes back to ALIGN when signal detect drops, the PHY is not ready, the recovered clock stops for 63 core cycles, word alignment is lost, code errors exceed ``ERR_THRESHOLD`` within 65,536 core cycles, or an INIT1 arrives. Code errors are counted once per recovered-clock cycle with any byte flagged. The last rule makes a lane that is lost in one direction lost in both.

A lane starts sending STANDBY when the lane set no longer uses it in either direction, or when it receives STANDBY while neither set of its end uses it and no lane-set change of its end wants it. In the first case the lane must have been ACTIVE for 64 core cycles and then unused in both directions, and wanted by no lane-set change, for 64 more. The second wait is 512 cycles when this end has neither used, wanted nor woken the lane since the link came up or the lane was last in standby or OFF, because the far end may have woken or enabled the lane to use it and its marker beat can still be on its way. From then on it is committed to standby, so it keeps sending STANDBY, no marker beat or new lane set names it, and it goes to standby once it has both sent and received STANDBY, even when a lane-set change wants it meanwhile and then wakes it. A STANDBY received on a lane that its end still uses or wants is not answered.

An end takes a lane as committed by the far end once STANDBY has arrived on it for three core cycles in a row while its receive set does not use the lane. No new set of this end names such a lane. A planned change of this end that wants it and has not switched yet is dropped, so that the lane can answer and sleep, and a later request wakes it. A transmit set that already uses it, because the far end committed the lane just before this end's marker beat added it, switches off it as for a cleared ``LANE_EN`` bit: at the next frame boundary to the largest set of its other healthy lanes, followed by LFAIL. When no other healthy lane is left, the lane answers the STANDBY at once, and the set moves to a woken lane as after a lane loss (see `Lane-set changes`_).

A lane that has both sent and received STANDBY sends STANDBY for 64 more core cycles and then goes to standby, so that every word it sent before reaches the far receiver before the signal goes. A far end that powers down as soon as it has both sent and received STANDBY, without those 64 cycles, can leave its last STANDBY words in this end's receive path when the recovered clock stops. A lane that has sent STANDBY and then loses its signal, its PHY ready or its recovered clock therefore goes to standby as well, whether or not STANDBY has arrived, and ``LANE_DOWN`` does not count it. An INIT1 received or code errors over ``ERR_THRESHOLD`` still take such a lane to ALIGN. A lane that loses its signal before it has sent STANDBY has been lost and leaves ACTIVE as above. In standby the PHY is powered down and only signal detect is watched. A rising edge of signal detect or a local request wakes it. In WAKE the PHY is powered up and the lane sends INIT1, and it goes to ALIGN once the PHY is ready and its receive side, which runs on the recovered clock, has answered that the lane stopped. A lane whose far end sends no signal has no recovered clock, so it can wait in WAKE until the far end's words arrive.

After a link reset the link comes up on the first lane set (see `Lane-set changes`_). With the reset values that is lane 0 alone.

Lane-set changes
----------------

A lane set is a mask of 1, 2 or 4 lanes. A planned change is two-ended. Going up, the requester sends LREQ with the new mask, both ends wake the lanes, and each transmitter switches at its next frame boundary once the new lanes are ACTIVE. Going down needs the partner's LACK. A change up whose new lanes have not all been ACTIVE for 64 core cycles ``WAKE_TIMEOUT`` cycles after it started is dropped without a link reset, and the end asks again no sooner than 255 cycles later. Each transmitter switches at a frame boundary with a marker beat carrying the new mask on every lane of the old and new sets, and the receiver switches on that marker. A transmitter names a lane in a marker beat only once the lane has been ACTIVE for 64 core cycles, because words that arrive on a lane before it is ACTIVE are dropped. A far end that switches earlier loses its marker there, which costs a replay.

Clearing the ``LANE_EN`` bit of a lane takes the lane out in order. A lane that neither the transmit nor the receive set uses turns off (OFF) at once. When the transmit set uses it, the transmitter switches at its next frame boundary to the largest set of 1, 2 or 4 lanes of the current set whose bits are still set, and then sends LFAIL with the new mask. The far end switches its own transmitter at its next frame boundary, as on any LFAIL. Every lane keeps carrying its words through both switches, so neither receiver reports a break and nothing is replayed. The exception is a lane whose bit is cleared while a planned change is adding it and the far end's switching marker is still on its way. The lane is then in neither set at this end and turns off at once, so the far end sees a lane loss and retry recovers what it sent on the lane. The lane turns off once neither set uses it, and it is not used again until its bit is set. If no lane of the set keeps its bit, the transmitter wakes the lowest enabled lane in standby and moves the set to the first enabled lane that has been ACTIVE for 64 core cycles. A lane committed to standby at either end is not taken until it has slept. When no enabled lane is in standby yet, the transmitter waits, and it wakes the lowest one as soon as one reaches standby.

The far end is told with LFAIL rather than asked with LREQ, because its own lane-count policy may want more lanes than the new set and would not acknowledge a down request. While the far transmitter still uses the lane, LFAIL is sent again every 1,024 cycles. A lane still in use ``WAKE_TIMEOUT`` cycles after its bit was cleared turns off anyway, which the far end sees as a lane loss. Clearing every bit turns every lane off at once, and the link fails after ``WAKE_TIMEOUT`` cycles.

The clearing end counts the lane in ``LANE_DOWN`` when the lane turns off. The far end receives no STANDBY before the signal goes. When its lane has not yet started sending STANDBY, it leaves ACTIVE as on any loss, counts in ``LANE_DOWN`` and then waits in ALIGN, without signal, until the bit is set again and the clearing end starts initialization on the lane. A lane in ALIGN is not one the far end can wake, so the far end asks for no lane set that needs it meanwhile. When its sets left the lane long enough before the signal goes that it has already committed the lane to standby, the lane goes to standby without a count, as any committed lane that loses its signal. Which of the two happens depends on the round trip against the 64-cycle vote wait, with a boundary near 0.7 µs that this specification does not fix to the cycle. A later wake of it at the far end finds no signal, so it waits in WAKE (see `Lanes`_) until the clearing end's INIT1 words arrive when the bit is set again.

After ``rst_n`` and after any other link reset, each transmitter takes the lowest enabled lane that is ACTIVE as its first set, and the link comes up on it. A lane other than the lowest enabled one is taken only once it has been ACTIVE for 64 core cycles, so that both ends pick the same lane when lanes come up a few cycles apart. Until the link is up the choice follows lane health and ``LANE_EN``, no wake timeout runs, and ``STATUS.TX_MASK`` shows the lane chosen, or the lowest enabled lane while no enabled lane is ACTIVE. Each receiver starts on the lane that the same rule gives at its own end, and ``STATUS.RX_MASK`` follows that lane until the first word or marker arrives. If the first marker arrives on another lane and names none of the receiver's lanes, the receiver realigns on it without reporting a break.

A lane can become ACTIVE at the two ends up to a one-way delay apart, so the two ends can still take different first lanes, and a failover can also leave them on different sets. Once the link is up each end therefore compares its transmit set with its receive set, which is the far end's transmit set. The two sets are out of line when they have one size but differ, or when the smaller one is not inside the larger one. When they have been out of line and unchanged for 256 core cycles, with no lane-set change of this end in progress, one end moves its transmit set: the end with the smaller set, or, for sets of one size, the end whose mask is the larger number. It switches at its next frame boundary with a marker beat to as many lanes of the far end's set as it has now, its own lanes first and then the lowest, and sends no lane-set control. Only enabled lanes that have been ACTIVE for 64 core cycles and are committed to standby at neither end are taken. A lane of the far end's set whose ``LANE_EN`` bit is clear at this end is not taken, and the far end is moved instead by the LFAIL that is sent every 1,024 cycles while the far transmitter uses such a lane.

Lane loss and failover
----------------------

When a lane of the set leaves ACTIVE, the receiver reports a break and realigns on the survivors, the transmitter switches to the largest healthy set of 1, 2 or 4 lanes and sends LFAIL with that mask, and frames lost meanwhile are recovered by retry. The switch is made at the next frame boundary or with the next marker beat that falls due, whichever comes first. The transmitter never stalls on a lane that has left ACTIVE. A change in progress when a lane is lost is dropped and the set recomputed.

An LFAIL whose mask is a legal set of ACTIVE, enabled lanes makes the receiving end switch its transmitter to that mask at its next frame boundary. It drops a planned change that has not yet reached its frame boundary. An LFAIL that arrives while a switch already waits for its frame boundary is ignored.

Every marker beat carries the mask of the set that the beats after it are striped over. Once the link is up, a marker beat that any lane carries never names a lane that has left ACTIVE, because the far end rejects such a marker. In the few cycles between the loss of a lane of the set and the choice of the healthy set that replaces it, a marker beat that falls due waits, and so does the beat behind it. When no lane of the set is left, marker beats are not held, and no lane carries them. Beats are then dropped whole. Once lanes are ACTIVE again, the transmitter restarts as after a failover, even when every lane of the old set is back: it switches to the largest healthy set of the lanes that are ACTIVE with a marker beat on every lane of the old and new sets, and sends LFAIL with the new mask. No beat goes out between the return of the first lane and that marker beat, because the far receiver is still hunting. Beats that fall due meanwhile are dropped, a RETRY and its replay included, and retry recovers them through the far end's next NACK or the ACK timeout.

Losing the last active lane while others are in standby is not link failure. Both ends keep retry, sequence and credit state, wake the lowest standby lane, switch to it with a marker beat and let retry replay. The ACK timeout and the escalation counters are held during the wake. The link fails only when no lane reaches ACTIVE within ``WAKE_TIMEOUT`` cycles.

Link reset
----------

A link reset is caused by ``rst_n``, by a write of 1 to ``CTRL.LINK_RST``, by a flow-control error, by ``NACK_LIMIT`` NACKs sent within ``NACK_WINDOW`` cycles, by ``RETRY_LIMIT`` replays in a row without progress, by a wake timeout, or by a fresh INIT word of a new link reset of the far end while this end holds link state (see below). ``CTRL.ESC_EN`` gates the flow-control error, ``NACK_LIMIT`` and ``RETRY_LIMIT``, which with the bit clear are counted but cause no link reset. ``CTRL.LINK_RST``, a wake timeout and a fresh INIT word cause one whatever ``CTRL.ESC_EN`` holds. A replay counts towards ``RETRY_LIMIT`` only when it starts with ``acked`` where the previous replay left it, so the first replay after ``acked`` has moved does not count, and the link reset comes with the ``RETRY_LIMIT``-th replay without progress. A link reset does the following:

- The retry stores are flushed and ``snc_tx``, ``p_tx``, ``acked``, ``snc_rx``, ``p_rx`` and recovering return to zero. All credit counts return to zero.
- Receive words not yet written to a buffer are dropped. A packet partly written or partly delivered is ended with ``m_axis_tlast`` and ``m_axis_tuser`` on the last beat the buffer holds for it. Complete packets in the receive buffers are delivered.
- The rest of a transmit packet whose first words were already sent is discarded, up to and including its ``tlast`` beat, and ``s_axis_tready`` is high for those beats from the cycle given below. Packets not yet started stay in the transmit buffers.
- All lanes go back to ALIGN and send INIT1 with the fresh flag set and the generation toggled. The fresh flag stays set in every INIT word until the link is up again.
- After the link is up, every receive buffer grants all its free space again.

An end whose link is up does its own link reset at once when a lane receives a fresh INIT word of a new link reset of the far end, because the far end has lost its sequence and credit state. The far end keeps sending fresh INIT words until its own link is up, so some of them arrive after this end has answered its reset and is up again. Each lane tells the two apart by the generation, with three states that it keeps for the far end:

- While this end is in a link reset, every INIT word received sets the state. A fresh word records its generation, and a word without the fresh flag makes the generation unknown. A data or control word turns a recorded generation into up and leaves the other states as they are. The generation is unknown when this end's link reset starts, after a reset of the lane's RX side and when the lane starts running after OFF, STANDBY or WAKE.
- Once this end's link is up, a fresh INIT word with the recorded generation is a late word of the reset this end has answered and is ignored. A fresh INIT word with the other generation is new. With the generation unknown, the first fresh INIT word records its generation and is ignored.
- A data or control word, or an INIT word without the fresh flag, received while this end's link is up shows that the far end is up, and from then on every fresh INIT word is new.

A new INIT word starts the link reset only when the INIT word received just before it on the same lane was new as well. INIT words carry no CRC, so one corrupted flag byte must not reset the link. A far end in a link reset sends only INIT words on each of its lanes, so its reset is seen one word later.

A lane that is re-initialized after an ordinary lane loss sends the fresh flag clear, so the far end keeps its state. Because the generation is one bit, two link resets of one end within one round trip can look like one to the far end. A far end that leaves ``rst_n`` sends generation 0, so a lane that has recorded generation 0 and has not yet seen the far end up ignores that reset.

Across a link reset a channel may lose packets and may deliver one cut packet (ended with ``m_axis_tuser``), but never reorders or duplicates them. Packets accepted after both ends are up again are delivered exactly.

Every cause other than ``rst_n`` is taken in one cycle, which we call cycle *c*: the cycle in which the write to ``CTRL`` completes with ``s_apb_pready`` high, or the cycle of the error or the received INIT word. ``ysl_mgmt`` holds the link reset in a flop for 16 cycles, and every unit acts on its own registered copies of that flop. All copies are one flop behind the same source, so the units enter and leave the link reset in the same cycle and never disagree. ``rst_n`` takes the separate path of `Clocks and resets`_, two cycles behind the port in every unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lag after the cause (core cycles)
     - In link reset
   * - ``ysl_mgmt``, the link reset flop itself
     - 1
     - c+1 to c+16
   * - ``ysl_mgmt`` (escalation counters, lane-count policy), ``ysl_vcbuf``, ``ysl_qos``, ``ysl_txfrm``, ``ysl_retry``, ``ysl_rxchk``, ``ysl_bond``, every ``ysl_lane``
     - 2
     - c+2 to c+17

A further cause in cycles c+1 to c+16 is absorbed by the link reset in progress. While the units are in link reset:

- no word is written to a lane, so each lane sends only its own lane words (INIT1 once it has gone back to ALIGN);
- nothing received is written to a receive buffer or counted as credit, and from cycle c+3 no received beat, word, broadcast message or token is presented inside the link logic at all;
- ``s_axis_tready`` and ``s_bc_tready`` follow the transmit buffer space as at any other time, because a link reset keeps the transmit buffers;
- ``m_axis_tvalid`` and ``m_bc_tvalid`` continue for complete packets, messages and the cut beats, because a link reset keeps the receive buffers.

The first cycle in which a unit works normally again is c+18.

When the ``tlast`` beat of a cut transmit packet has not been taken by cycle c+17, the later beats of that packet are dropped at the channel input, and its words already in the transmit buffer leave it unsent. The channel's ``s_axis_tready`` is high in every cycle from c+27 until that ``tlast`` beat has been taken, so each cut channel takes the rest of its packet at the pace of its own source, whatever the other channels and their sources do. A cut packet whose ``tlast`` beat was taken by cycle c+17 is already held whole, and its rest is removed from the buffer without any wait on a source.

Clock gating
------------

Every storage and pipeline flop group sits behind a clock gate (``ysl_clock_gate``) that is enabled only in cycles in which the group loads, and every RAM macro is selected only on access. ``cg_test_en`` forces every gate open.

The clock-disabled share is the figure of the 5% load target. It counts storage and pipeline flops only:

- A flop behind a gate adds, for every cycle of the gate's input clock, one flop-cycle to the total and one to the disabled count when the gate's enable was low.
- A storage or pipeline flop on a free-running clock adds every cycle of its clock to the total and never counts as disabled.
- Control state on a free-running clock (the groups in the last table) is left out, as are the RAM macros, which are not flops.
- Cycles in which a lane clock has stopped add nothing.

The flop counts are those of the synthesis build after elaboration, in which the large RAMs are SRAM macros and constant or unused flops are removed. The ``FLOPS`` parameter of every gate equals the number of flops on its gated clock, and ``make elab`` fails when one differs. Yosys counts the following.

.. list-table::
   :header-rows: 1

   * - Group
     - Clock
     - Flops
   * - behind the 997 clock gates
     - all
     - 39,300
   * - storage and pipeline on a free-running clock
     - ``clk``
     - 1,119
   * - control state on a free-running clock
     - all
     - 6,728

The storage and pipeline flops on the free-running core clock are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Flops
   * - ``ysl_bond``
     - deskew pop register and received beat
     - 296
   * - ``ysl_rxchk``
     - running CRC-16 and the fields passed on by ANLS
     - 40
   * - ``ysl_txfrm``
     - running CRC-16 (16) and idle-frame LFSR (32)
     - 48
   * - ``ysl_mgmt``
     - APB read data
     - 32
   * - ``ysl_vcbuf``
     - ingress registers of the eight channel ports (592), channel, count and word selects of the TX write pick and read pipeline (81), and channel and landing fields of the RX input register (30)
     - 703

The control state left out of the figure is listed below. These flops hold state, counts, pointers, timers, valid flags or synchronizer stages. The lane figures are for the four lanes together, and the receive lane clock counts are per lane.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
     - ``clk``
     - ``tx_lane_clk``
     - ``rx_lane_clk``
   * - ``ysl_sync`` in every unit
     - synchronizer stages of the clock crossings
     - 672
     - 304
     - 72
   * - ``ysl_async_fifo`` in ``ysl_lane``
     - Gray and binary pointers of the lane FIFOs
     - 320
     - 160
     - 40
   * - ``ysl_reset_copy`` in every unit
     - registered reset and link-reset copies
     - 249
     - 24
     - 8
   * - ``ysl_top``
     - reset entry registers
     - 1
     - 1
     - 1
   * - ``ysl_lane``
     - lane state, init, beat and standby flush timers, synchronized lane status, FIFO bank pointers, bank select copies and levels, line mode and run flags
     - 512
     - 84
     - 7
   * - ``ysl_bond``
     - lane-set handshake state, timers and masks, marker and empty-beat counters, receive valid flags, fill level and alignment
     - 506
     -
     -
   * - ``ysl_rxchk``
     - stage valid and word-class flags, item order copies, hold descriptors and pointers with the copies of the release step, receive sequence state and timers
     - 615
     -
     -
   * - ``ysl_txfrm``
     - read and queue pointers and their registered copies, counts, valid flags, sequence and timers
     - 443
     -
     -
   * - ``ysl_retry``
     - store flags, replay state, sequence state and timers
     - 176
     -
     -
   * - ``ysl_qos``
     - schedule slot, grant state and settle counter
     - 131
     -
     -
   * - ``ysl_vcbuf``
     - per-channel pointers, counts, credits, wait timers, valid flags, the discard state of cut packets, and registered link-reset and select copies
     - 1,962
     -
     -
   * - ``ysl_mgmt``
     - APB handshake, interrupt status, lane state copies and link-reset counter
     - 56
     -
     -

Registers
---------

The APB slave has a 12-bit byte address and 32-bit registers at word-aligned offsets. Every access takes exactly one wait state, apart from the accesses held by a core reset (see `Clocks and resets`_). The address, direction, write data and strobes are registered in the setup cycle, the register is read in the first access cycle, and ``s_apb_pready`` is high in the second with ``s_apb_prdata`` and ``s_apb_pslverr``. A read therefore returns the register as it stood in the first access cycle. ``pstrb`` selects the bytes written.

A write takes effect at the end of the cycle in which ``s_apb_pready`` is high, which we call cycle *w*. That is also the cycle in which a counter clear or an IRQ_STATUS clear meets an event (see `Requests that meet`_). A field that acts inside ``ysl_mgmt`` (CTRL.ESC_EN, IRQ_ENABLE, LANE_CFG.LANES_MIN and LANES_MAX, WATERMARK, HOLD and ESC_CFG) holds its new value from cycle *w* + 1. Every other unit registers its configuration inputs on entry, so every other field, and LANE_CFG.LANE_EN in the lanes and in ``ysl_bond``, takes effect there in cycle *w* + 2. A write of 1 to CTRL.LINK_RST makes cycle *w* the cause cycle *c* of a link reset. An access to an offset not listed here completes with ``pslverr`` high, reads zero and writes nothing. A write to a read-only register is ignored without error. Counters are 16 bits, saturate at 0xFFFF and clear on any write.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x59534C01
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0x00000002
     - [0] LINK_RST (write 1 to request, reads 0), [1] ESC_EN (escalation to link reset enabled)
   * - 0x008
     - STATUS
     - RO
     - 0x00000110
     - [0] LINK_UP, [1] RETRY_HOLD (the ACK timeout and the escalation counts are held for a wake, the link being up with no lane of the set ACTIVE), [7:4] TX_MASK, [11:8] RX_MASK, [22:16] OUTSTANDING, [29:24] SLOT
   * - 0x00C
     - LANE_STATE
     - RO
     - 0
     - [4i+2:4i] state of lane i
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] LINK_UP, [1] LINK_DOWN, [2] LINK_RESET, [3] BAD_TKEEP, [4] FLOW_ERR, [5] LANE_DOWN, [6] NACK_RX, [7] ACK_TIMEOUT
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - LANE_CFG
     - RW
     - 0x00004011
     - [3:0] LANE_EN, [6:4] LANES_MIN (1, 2 or 4), [10:8] reserved, [14:12] LANES_MAX (1, 2 or 4)
   * - 0x01C
     - ERR_THRESHOLD
     - RW
     - 16
     - [7:0] code errors that take a lane out, counted in fixed windows of 65,536 core cycles from the cycle the lane becomes ACTIVE
   * - 0x020
     - ACK_TIMEOUT
     - RW
     - 2048
     - [15:0] cycles
   * - 0x024
     - NACK_TIMEOUT
     - RW
     - 2048
     - [15:0] cycles
   * - 0x028
     - FULL_TIMEOUT
     - RW
     - 1024
     - [15:0] cycles
   * - 0x02C
     - IDLE_INTERVAL
     - RW
     - 1024
     - [15:0] cycles
   * - 0x030
     - ACK_DELAY
     - RW
     - 32
     - [7:0] cycles an accepted FCT waits for an ACK
   * - 0x034
     - TX_WAIT
     - RW
     - 64
     - [15:0] cycles before a partial frame is ready
   * - 0x038
     - CREDIT_LIMIT
     - RW
     - 4096
     - [15:0] reservation credit saturation, 1/64 frame units
   * - 0x03C
     - SLOT_LEN
     - RW
     - 96
     - [15:0] cycles per schedule slot (1 or more)
   * - 0x040
     - WAKE_TIMEOUT
     - RW
     - 8192
     - [15:0] cycles
   * - 0x044
     - WATERMARK
     - RW
     - 0x00400300
     - [10:0] HIGH, [26:16] LOW, transmit buffer words over all channels. The wanted lane count is 1 after ``rst_n`` or a link reset, doubles once occupancy has been above HIGH for ``UP_HOLD`` + 1 cycles in a row and halves once it has been below LOW for ``DOWN_HOLD`` + 1 cycles in a row. Occupancy equal to a watermark is neither above nor below it.
   * - 0x048
     - HOLD
     - RW
     - 0x10000400
     - [15:0] UP_HOLD, [31:16] DOWN_HOLD, cycles (see WATERMARK). The count never exceeds ``LANES_MAX`` or the largest of 4, 2 and 1 that the enabled lanes allow, and never falls below ``LANES_MIN`` within that limit. A limit written past the count moves it within three cycles.
   * - 0x04C
     - ESC_CFG
     - RW
     - 0x04001020
     - [7:0] NACK_LIMIT, [15:8] RETRY_LIMIT, [31:16] NACK_WINDOW in units of 16 cycles
   * - 0x080 + 4c
     - CH_CFG[c]
     - RW
     - 0x00000800
     - [3:0] PRIORITY, [14:8] RESERVATION (0 to 64)
   * - 0x0C0 + 8c
     - SCHED_LO[c]
     - RW
     - 0xFFFFFFFF
     - schedule mask, slots 0 to 31
   * - 0x0C4 + 8c
     - SCHED_HI[c]
     - RW
     - 0xFFFFFFFF
     - schedule mask, slots 32 to 63
   * - 0x100 + 4n
     - counters
     - RO, clear on write
     - 0
     - see below
   * - 0x180 + 4i
     - LANE_CODE_ERR[i]
     - RO, clear on write
     - 0
     - code errors on lane i
   * - 0x190 + 4i
     - LANE_DOWN[i]
     - RO, clear on write
     - 0
     - times lane i left ACTIVE for ALIGN, a link reset included; going to standby does not count

Counters at 0x100 + 4n, by n: 0 FRAMES_TX, 1 FRAMES_RX, 2 BC_TX, 3 BC_RX, 4 FCT_TX, 5 FCT_RX, 6 ACK_TX, 7 NACK_TX, 8 ACK_RX, 9 NACK_RX, 10 RETRY_TX, 11 RETRY_RX, 12 CRC_ERR, 13 FRAMING_ERR, 14 SEQ_GAP, 15 DUPLICATE, 16 STALE, 17 FULL_TX, 18 FULL_RX, 19 ACK_TIMEOUTS, 20 FB_IGNORED, 21 IDLE_TX, 22 LINK_RESETS, 23 BAD_TKEEP, 24 FLOW_ERR, 25 BOND_BREAK. FRAMES_TX, BC_TX, FCT_TX and IDLE_TX count new items only, not replayed ones. ACK_RX and NACK_RX count feedback taken. BOND_BREAK counts the breaks that the receiver reports to the receive check when it loses a lane of the set or its alignment (a marker out of line included), and a link reset counts once in it.

An IRQ_STATUS bit is set by its event and cleared by writing 1 to it. ``irq`` comes from a flop and is high in a cycle when, in the cycle before, any bit of IRQ_STATUS was set with its IRQ_ENABLE bit. A bit is set at the end of the cycle of its event, so ``irq`` rises two cycles after the event, and it falls in cycle *w* + 2 after the write that clears or disables the last enabled bit.

The reset values give a working link on lane 0 at any line rate without a register write.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - APB write to a counter and an event it counts
     - the write wins and the event is not counted
   * - W1C of an IRQ_STATUS bit and a new event for it
     - the bit stays set
   * - CTRL.LINK_RST written and an escalation cause
     - one link reset
   * - ACK and NACK in one beat, or two items in one beat
     - taken in wire order
   * - an FCT received and a frame start on the same channel
     - both apply to the far-end credit
   * - receive-buffer write and AXI read in one bank
     - the write goes first, the read waits a cycle
   * - two receive-buffer writes in one bank (frame end and frame start of two channels)
     - both complete, the second through the bank's read port
   * - an ACK during a replay
     - frees items and moves the replay past them
   * - a NACK during a replay
     - restarts the replay
   * - a QoS decision and a slot change that bars it
     - the decision is dropped and taken again
   * - a link reset and an AXI or APB transfer
     - AXI transfers follow the link reset rules; APB is not affected

Limits
------

- Throughput needs dense frames. With packets of 64 to 4,096 bytes (uniform) about 93.6% of the line words carry payload. Traffic made only of 64-byte packets is capped near 88% by the four EOP words per frame.
- The 1,024-word retry store is sized for a 2.5 µs round trip. A data-store entry is counted from the start of its frame until the ACK that covers the frame frees it, which takes the round trip plus the pipelines of the ACK loop below, 333 core cycles (3.47 µs) at a 2.5 µs round trip. Full rate on two lanes at 6.25 Gb/s (9.2 Gb/s of payload, 3.0 payload words per core cycle) would need about 1,040 entries held all the time, and a data frame is admitted only while at most 884 entries are in use or owed. Two lanes at 6.25 Gb/s over a 2.5 µs round trip therefore reach 8.14 and 8.15 Gb/s (``make test-link``, ``long_round_trip_two_lanes``), short of the 9.2 Gb/s that full rate needs. This is a listed known issue. Four lanes faster than 2.5 Gb/s each at that round trip are limited by the store as well.
- 512 words per receive channel cover one channel at full rate up to a 1.6 µs round trip, and all channels together up to 2.5 µs.

ACK loop
~~~~~~~~

The table follows one data frame from its start to the cycle its entries are free again, and then to the next frame start that can use them. Figures marked measured are means over the saturated window of ``long_round_trip_two_lanes`` (``make test-link``, seed 60, A to B), taken by timing the frame's EDF and the ACK that covers it at every unit interface with a monitor that is not kept in the repository. They were taken on a build whose frames were cut to the store room, a change that was not kept, so the frame stage differs from the committed RTL while the pipeline stages are the same. The others are read from the RTL.

.. list-table::
   :header-rows: 1

   * - Stage
     - Core cycles
     - Source
   * - frame start decision to ``frm_start`` at vcbuf
     - 1
     - RTL
   * - frame: buffer read (3), push register, word queue, packer and CRC stage, and the frame's words at line rate, until the EDF enters txfrm's output register
     - 23.8 (15 to 37)
     - measured
   * - TX pipeline: txfrm output to bond, bond to the lane TX FIFO
     - 1.5
     - measured
   * - lane TX FIFO, clock crossing and PHY TX, behind the words already queued
     - 10.4 (5 to 12)
     - measured
   * - line, one way
     - 120
     - testbench setting
   * - far PHY RX, word alignment, clock-compensation FIFO and bond deskew
     - 11.5
     - measured
   * - far receive check, DEMUX to JUDGE accepting the frame
     - 6
     - measured
   * - ACK generation: ``ack_due``, control candidate register, placement in a beat, and the beat to bond
     - 4.6
     - measured
   * - far TX pipeline, lane TX FIFO, clock crossing and PHY TX for the ACK
     - 10.7
     - measured
   * - line, back
     - 120
     - testbench setting
   * - PHY RX, alignment, clock-compensation FIFO and bond deskew at this end
     - 12.5
     - measured
   * - receive check to ``fb_valid``
     - 6
     - measured
   * - retry feedback entry register, layer 1 take and the free pointer read from the seq table
     - 3
     - measured, and RTL
   * - retry room limit and room registers, seen by txfrm at its next decision
     - 2
     - RTL
   * - total
     - 333
     -

Every register in the retry, txfrm and vcbuf stages above is at a unit boundary, behind a one-hot row select of 64 entries, between two adds that would exceed 16 bits in one cycle, or at a macro pin. The largest parts after the line are the lane FIFOs, where an ACK waits behind the words bond keeps queued, and the lane receive path.

Line-word budget
~~~~~~~~~~~~~~~~

The table counts every lane word slot that A sent in the window of ``throughput_two_lanes`` (``make test-link``, seed 21). Both lanes run at 6.25 Gb/s, every channel is saturated both ways with 64- to 4,096-byte packets, and the round trip is 1 µs. The B to A direction gives the same shares to within 0.02 points.

.. list-table::
   :header-rows: 1

   * - Words
     - Slots
     - Share
   * - payload (data words of new data frames)
     - 91,221
     - 93.46%
   * - SDF, EOP and EDF of those frames
     - 3,025
     - 3.10%
   * - ACK
     - 1,427
     - 1.46%
   * - FCT
     - 1,426
     - 1.46%
   * - NULL pads
     - 320
     - 0.33%
   * - lane markers
     - 190
     - 0.19%
   * - broadcast frames, replays, NACK, FULL, RETRY, idle frames, lane-set controls, FILL, INIT and STANDBY
     - 0
     - 0
   * - total
     - 97,609
     - 100%

The sinks take 9.33 to 9.34 Gb/s each way with seeds 5, 7, 11, 21 and 31, so the margin over the 9.2 Gb/s target is about 1.4% of the line. Most NULL pads come from two FCTs that fall due together, which cannot share a beat. An empty beat sends no word and could show only as FILL on a lane that runs dry. No FILL was sent, because the two lanes, not the beat, limit the rate.
