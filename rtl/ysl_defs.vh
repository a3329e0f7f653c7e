// Shared codes, widths and field positions of the Yonne-SLC link controller.
`ifndef YSL_DEFS_VH
`define YSL_DEFS_VH

// SIZES
`define YSL_NUM_CH          8           // data virtual channels
`define YSL_BC_CH           4'd8        // channel number of broadcast in FCTs
`define YSL_NUM_LANES       4
`define YSL_AXI_W           64
`define YSL_KEEP_W          8
`define YSL_BC_W            64
`define YSL_WORD_W          32
`define YSL_KFLAG_W         4           // one K flag per byte
`define YSL_BEAT_WORDS      4
`define YSL_BEAT_W          128
`define YSL_BEAT_K_W        16
`define YSL_PHY_W           64          // two words per lane clock
`define YSL_PHY_K_W         8
`define YSL_TAG_W           4           // buffer tag of a data word
`define YSL_SEQ_W           7
`define YSL_SEQ_MOD         128
`define YSL_WINDOW          63          // unacknowledged items at most
`define YSL_FRAME_MAX       64          // data words per data frame
`define YSL_TOKEN_WORDS     64          // words granted by one data FCT
`define YSL_BC_TOKEN_MSGS   8           // messages granted by one broadcast FCT
`define YSL_TX_BUF_WORDS    128         // per channel
`define YSL_RX_BUF_WORDS    512         // per channel
`define YSL_BC_TX_DEPTH     16          // messages
`define YSL_BC_RX_DEPTH     16          // messages
`define YSL_RETRY_WORDS     1024
`define YSL_RETRY_BC_DEPTH  16
`define YSL_RETRY_FCT_DEPTH 64
`define YSL_SEQTAB_DEPTH    64
`define YSL_LANE_MASK_W     4
`define YSL_APB_ADDR_W      12
`define YSL_APB_DATA_W      32

// BUFFER TAG {last, error end, valid bytes - 1}
`define YSL_TAG_LAST        3
`define YSL_TAG_ERR         2
`define YSL_TAG_VB_HI       1
`define YSL_TAG_VB_LO       0

// LINE WORD
// Byte 0 is bits [7:0] and goes first on the line. A control word carries
// a K symbol in byte 0 and K flags 4'b0001. A data word has K flags 4'b0000.
`define YSL_K_CTRL          4'b0001
`define YSL_K_DATA          4'b0000

// K symbols of byte 0
`define YSL_KS_LANE         8'hBC       // K28.5 lane words, removed in ysl_lane
`define YSL_KS_MARK         8'h3C       // K28.1 lane marker, removed in ysl_bond
`define YSL_KS_FRM          8'h1C       // K28.0 SDF, SBF, EOP and NULL
`define YSL_KS_EDF          8'hFB       // K27.7 end of data frame
`define YSL_KS_EBF          8'hFD       // K29.7 end of broadcast frame
`define YSL_KS_SCW          8'h5C       // K28.2 single-word control with CRC-8

// Byte 1 of a K28.0 word
`define YSL_FRM_NULL        8'h00
`define YSL_FRM_SDF         8'h01       // byte 2 channel
`define YSL_FRM_SBF         8'h02
`define YSL_FRM_EOP         8'h03       // byte 2 {error end, 4'b0, valid bytes}

// EOP byte 2
`define YSL_EOP_ERR_BIT     7
`define YSL_EOP_VB_HI       2
`define YSL_EOP_VB_LO       0           // 1 to 4 valid bytes in the last data word

// EDF and EBF: byte 1 {polarity, sequence}, byte 2 CRC-16 high, byte 3 CRC-16 low

// K28.2 words: byte 1 {type, argument}, byte 2 {polarity, sequence}, byte 3 CRC-8
`define YSL_SCW_SIF         4'h1
`define YSL_SCW_ACK         4'h2
`define YSL_SCW_NACK        4'h3
`define YSL_SCW_FULL        4'h4
`define YSL_SCW_RETRY       4'h5
`define YSL_SCW_FCT         4'h6        // argument channel, 8 is broadcast
`define YSL_SCW_LREQ        4'h8        // argument lane mask
`define YSL_SCW_LACK        4'h9        // argument lane mask
`define YSL_SCW_LFAIL       4'hA        // argument lane mask

// Lane words: byte 1 type, byte 2 flags, byte 3 lane number
`define YSL_LW_FILL         8'h00
`define YSL_LW_INIT1        8'h11
`define YSL_LW_INIT2        8'h12
`define YSL_LW_INIT3        8'h13
`define YSL_LW_STANDBY      8'h20
`define YSL_LW_FLAG_FRESH   0           // link state cleared since last link up

// Lane marker: byte 1 {4'hA, new lane mask}, byte 2 marker count, byte 3 ~byte 1
`define YSL_MARK_TAG        4'hA

// Whole-word constants
`define YSL_WORD_NULL       32'h0000_001C
`define YSL_WORD_FILL       32'h0000_00BC

// CRC
`define YSL_CRC16_POLY      16'h1021    // CRC-16/CCITT, MSB first
`define YSL_CRC16_INIT      16'hFFFF
`define YSL_CRC8_POLY       8'h07       // x^8 + x^2 + x + 1, MSB first
`define YSL_CRC8_INIT       8'hFF

// Idle frame payload: 32-bit Fibonacci LFSR x^32 + x^22 + x^2 + x + 1
`define YSL_IDLE_WORDS      3
`define YSL_LFSR_SEED       32'hACE1_2468

// LANE STATES
`define YSL_LS_W            3
`define YSL_LS_OFF          3'd0
`define YSL_LS_ALIGN        3'd1
`define YSL_LS_INIT1        3'd2
`define YSL_LS_INIT2        3'd3
`define YSL_LS_INIT3        3'd4
`define YSL_LS_ACTIVE       3'd5
`define YSL_LS_STANDBY      3'd6
`define YSL_LS_WAKE         3'd7

// LANE TX MODES
// Lane words the TX side sends while no core word is queued. The mode leaves
// the lane as line_mode, which bond reads for a committed standby.
`define YSL_TXM_W           3
`define YSL_TXM_OFF         3'd0
`define YSL_TXM_INIT1       3'd1
`define YSL_TXM_INIT2       3'd2
`define YSL_TXM_INIT3       3'd3
`define YSL_TXM_ACTIVE      3'd4
`define YSL_TXM_STANDBY     3'd5

// EVENT PULSES TO MGMT
`define YSL_EVT_VCBUF_W     4
`define YSL_EV_BAD_TKEEP    0
`define YSL_EV_RX_OVERRUN   1           // flow-control error
`define YSL_EV_BC_OVERRUN   2           // flow-control error
`define YSL_EV_TX_DISCARD   3           // half-sent packet dropped by link reset

`define YSL_EVT_RXCHK_W     12
`define YSL_EV_FRAME_OK     0
`define YSL_EV_BC_OK        1
`define YSL_EV_FCT_OK       2
`define YSL_EV_CRC_ERR      3
`define YSL_EV_FRAMING_ERR  4
`define YSL_EV_SEQ_GAP      5
`define YSL_EV_DUPLICATE    6
`define YSL_EV_STALE        7
`define YSL_EV_NACK_DUE     8
`define YSL_EV_RETRY_RX     9
`define YSL_EV_CODE_ERR     10
`define YSL_EV_FULL_RX      11

`define YSL_EVT_RETRY_W     6
`define YSL_EV_ACK_TAKEN    0
`define YSL_EV_NACK_TAKEN   1
`define YSL_EV_ACK_TIMEOUT  2
`define YSL_EV_FB_IGNORED   3
`define YSL_EV_REPLAY       4
`define YSL_EV_NO_PROGRESS  5

`define YSL_EVT_TXFRM_W     8
`define YSL_EV_DATA_SENT    0
`define YSL_EV_BC_SENT      1
`define YSL_EV_FCT_SENT     2
`define YSL_EV_IDLE_SENT    3
`define YSL_EV_ACK_SENT     4
`define YSL_EV_NACK_SENT    5
`define YSL_EV_FULL_SENT    6
`define YSL_EV_RETRY_SENT   7

`define YSL_EVT_BOND_W      4
`define YSL_EV_BREAK        0
`define YSL_EV_SWITCH       1
`define YSL_EV_MARK_ERR     2
`define YSL_EV_LINK_LOST    3

`define YSL_EVT_LANE_W      4
`define YSL_EV_LN_CODE_ERR  0
`define YSL_EV_LN_ALIGN_LOST 1
`define YSL_EV_LN_DOWN      2
`define YSL_EV_LN_FRESH_RX  3

// RETRY STORE ENTRY {K flags, word}
`define YSL_ENTRY_W         36
`define YSL_BEAT_ENTRY_W    144

// ITEM KINDS
`define YSL_ITEM_DATA       2'd0
`define YSL_ITEM_BC         2'd1
`define YSL_ITEM_FCT        2'd2

// REGISTER OFFSETS (byte addresses)
`define YSL_REG_ID            12'h000
`define YSL_REG_CTRL          12'h004
`define YSL_REG_STATUS        12'h008
`define YSL_REG_LANE_STATE    12'h00C
`define YSL_REG_IRQ_STATUS    12'h010
`define YSL_REG_IRQ_ENABLE    12'h014
`define YSL_REG_LANE_CFG      12'h018
`define YSL_REG_ERR_THRESHOLD 12'h01C
`define YSL_REG_ACK_TIMEOUT   12'h020
`define YSL_REG_NACK_TIMEOUT  12'h024
`define YSL_REG_FULL_TIMEOUT  12'h028
`define YSL_REG_IDLE_INTERVAL 12'h02C
`define YSL_REG_ACK_DELAY     12'h030
`define YSL_REG_TX_WAIT       12'h034
`define YSL_REG_CREDIT_LIMIT  12'h038
`define YSL_REG_SLOT_LEN      12'h03C
`define YSL_REG_WAKE_TIMEOUT  12'h040
`define YSL_REG_WATERMARK     12'h044
`define YSL_REG_HOLD          12'h048
`define YSL_REG_ESC_CFG       12'h04C
`define YSL_REG_CH_CFG        12'h080       // + 4 * channel
`define YSL_REG_SCHED         12'h0C0       // + 8 * channel, low then high word
`define YSL_REG_COUNTER       12'h100       // + 4 * counter number
`define YSL_REG_LANE_CODE_ERR 12'h180       // + 4 * lane
`define YSL_REG_LANE_DOWN     12'h190       // + 4 * lane
`define YSL_ID_VALUE          32'h5953_4C01
`define YSL_NUM_COUNTERS      26

// IRQ_STATUS bits
`define YSL_IRQ_LINK_UP       0
`define YSL_IRQ_LINK_DOWN     1
`define YSL_IRQ_LINK_RESET    2
`define YSL_IRQ_BAD_TKEEP     3
`define YSL_IRQ_FLOW_ERR      4
`define YSL_IRQ_LANE_DOWN     5
`define YSL_IRQ_NACK_RX       6
`define YSL_IRQ_ACK_TIMEOUT   7
`define YSL_IRQ_W             8

`endif
