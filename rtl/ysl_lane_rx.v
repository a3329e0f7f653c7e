// Lane RX side on the recovered clock: word alignment, lane word removal and status.
`include "ysl_defs.vh"
module ysl_lane_rx (
    input wire rx_lane_clk,
    input wire rx_lane_rst_n,
    input wire cg_test_en,

    // from the core domain, synchronized here
    input wire lane_run,
    input wire lane_active,
    input wire own_fresh,
    input wire own_gen,

    // PHY
    input wire [  `YSL_PHY_W-1:0] phy_rx_data,
    input wire [`YSL_PHY_K_W-1:0] phy_rx_k,
    input wire [`YSL_PHY_K_W-1:0] phy_rx_err,

    // clock-compensation FIFO write
    output wire                                      cc_flush,
    output wire [                               1:0] cc_num,
    output wire [2*(`YSL_WORD_W+`YSL_KFLAG_W+1)-1:0] cc_data,

    // status for the core domain
    output wire       aligned,
    output wire       align_lost_toggle,
    output wire       init_pair,
    output wire       init_late,
    output wire       init3_seen,
    output wire       init1_last,
    output wire       standby_last,
    output wire       fresh_new,
    output wire       far_gen,
    output wire       writing,
    output wire       run_echo,
    output wire       heartbeat,
    output wire [3:0] err_gray
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;
  localparam LOCK_COUNT = 3'd4;
  localparam FLAG_GEN = 1;  // INIT word byte 2, generation of the sender
  localparam FLAG_ECHO = 2;  // INIT word byte 2, generation the sender last received

  // Last lane-state word received
  localparam [2:0] LAST_NONE = 3'd0;
  localparam [2:0] LAST_INIT1 = 3'd1;
  localparam [2:0] LAST_INIT2 = 3'd2;
  localparam [2:0] LAST_INIT3 = 3'd3;
  localparam [2:0] LAST_STANDBY = 3'd4;

  // RESET COPIES
  // Copy 0 resets the ungated flops and opens the gate, copies 1 and 2 clear
  // the alignment and the status flops. The data flops are not reset,
  // because word_valid_reg qualifies every use of them.
  localparam RUN_RESET = 0;
  localparam ALIGN_RESET = 1;
  localparam STATUS_RESET = 2;

  wire [2:0] reset_copy;

  ysl_reset_copy #(
      .COPIES(3)
  ) u_reset_copy (
      .clk(rx_lane_clk),
      .d  (rx_lane_rst_n),
      .q  (reset_copy)
  );

  // CORE CONTROLS
  wire run_sync;
  wire active_sync;
  wire own_fresh_sync;
  wire own_gen_sync;

  ysl_sync #(
      .WIDTH(4)
  ) u_ctrl_sync (
      .clk  (rx_lane_clk),
      .rst_n(reset_copy[RUN_RESET]),
      .d    ({own_gen, own_fresh, lane_active, lane_run}),
      .q    ({own_gen_sync, own_fresh_sync, active_sync, run_sync})
  );

  // UNGATED STATE
  // The gate stays open for one cycle after run falls so that the gated
  // state clears before its clock stops.
  reg       run_prev_reg;
  reg       run_echo_reg;
  reg [1:0] beat_count_reg;

  always @(posedge rx_lane_clk) begin
    if (!reset_copy[RUN_RESET]) begin
      run_prev_reg   <= 1'b0;
      run_echo_reg   <= 1'b0;
      beat_count_reg <= 2'd0;
    end else begin
      run_prev_reg   <= run_sync;
      run_echo_reg   <= run_sync;
      beat_count_reg <= beat_count_reg + 2'd1;
    end
  end

  wire gclk;
  wire align_clear;
  wire status_clear;

  assign align_clear  = !reset_copy[ALIGN_RESET] || !run_sync;
  assign status_clear = !reset_copy[STATUS_RESET] || !run_sync;

  ysl_clock_gate #(
      .FLOPS(277)
  ) u_gate (
      .clk    (rx_lane_clk),
      .en     (run_sync || run_prev_reg || !reset_copy[RUN_RESET]),
      .test_en(cg_test_en),
      .gclk   (gclk)
  );

  // INPUT STAGE
  reg [  `YSL_PHY_W-1:0] cur_data_reg;
  reg [`YSL_PHY_K_W-1:0] cur_k_reg;
  reg [`YSL_PHY_K_W-1:0] cur_err_reg;
  reg [  `YSL_PHY_W-1:0] prev_data_reg;
  reg [`YSL_PHY_K_W-1:0] prev_k_reg;
  reg [`YSL_PHY_K_W-1:0] prev_err_reg;

  always @(posedge gclk) begin
    cur_data_reg  <= phy_rx_data;
    cur_err_reg   <= phy_rx_err;
    prev_data_reg <= cur_data_reg;
    prev_err_reg  <= cur_err_reg;
  end

  always @(posedge gclk) begin
    if (align_clear) begin
      cur_k_reg  <= {`YSL_PHY_K_W{1'b0}};
      prev_k_reg <= {`YSL_PHY_K_W{1'b0}};
    end else begin
      cur_k_reg  <= phy_rx_k;
      prev_k_reg <= cur_k_reg;
    end
  end

  // WORD ALIGNMENT
  // Each half of the received bytes can hold byte 0 of at most one word, so
  // a K flag in a half is one control word at the offset of that flag. A half
  // with more than one K flag is a control word at no legal offset.
  reg           locked_reg;
  reg     [1:0] offset_reg;
  reg     [1:0] cand_offset_reg;
  reg     [2:0] cand_count_reg;
  reg     [2:0] miss_count_reg;
  reg           lost_toggle_reg;

  reg           locked_next;
  reg     [1:0] offset_next;
  reg     [1:0] cand_offset_next;
  reg     [2:0] cand_count_next;
  reg     [2:0] miss_count_next;
  reg           lost_now;
  reg     [3:0] half_k;
  reg           half_single;
  reg     [1:0] half_pos;

  integer       half;

  always @(*) begin
    locked_next      = locked_reg;
    offset_next      = offset_reg;
    cand_offset_next = cand_offset_reg;
    cand_count_next  = cand_count_reg;
    miss_count_next  = miss_count_reg;
    lost_now         = 1'b0;
    for (half = 0; half < 2; half = half + 1) begin
      half_k = cur_k_reg[half*4+:4];
      half_single = (half_k == 4'b0001) || (half_k == 4'b0010) || (half_k == 4'b0100) ||
          (half_k == 4'b1000);
      half_pos = {half_k[3] | half_k[2], half_k[3] | half_k[1]};
      if (half_k != 4'b0000) begin
        if (half_single && (cand_count_next != 3'd0) && (cand_offset_next == half_pos)) begin
          if (cand_count_next != LOCK_COUNT) begin
            cand_count_next = cand_count_next + 3'd1;
          end
        end else if (half_single) begin
          cand_offset_next = half_pos;
          cand_count_next  = 3'd1;
        end else begin
          cand_count_next = 3'd0;
        end

        if (locked_next) begin
          if (half_single && (half_pos == offset_next)) begin
            miss_count_next = 3'd0;
          end else begin
            miss_count_next = miss_count_next + 3'd1;
            if (miss_count_next == LOCK_COUNT) begin
              locked_next     = 1'b0;
              miss_count_next = 3'd0;
              lost_now        = 1'b1;
            end
          end
        end else if (!lost_now && (cand_count_next == LOCK_COUNT)) begin
          locked_next     = 1'b1;
          offset_next     = cand_offset_next;
          miss_count_next = 3'd0;
        end
      end
    end
  end

  // Each extracted word takes the offset from a copy of its own, so that no
  // select drives the byte muxes of both words.
  (* keep *) reg [1:0] word_offset_reg[0:1];

  always @(posedge gclk) begin
    if (align_clear) begin
      word_offset_reg[0] <= 2'd0;
      word_offset_reg[1] <= 2'd0;
    end else begin
      word_offset_reg[0] <= offset_next;
      word_offset_reg[1] <= offset_next;
    end
  end

  always @(posedge gclk) begin
    if (align_clear) begin
      locked_reg      <= 1'b0;
      offset_reg      <= 2'd0;
      cand_offset_reg <= 2'd0;
      cand_count_reg  <= 3'd0;
      miss_count_reg  <= 3'd0;
      lost_toggle_reg <= 1'b0;
    end else begin
      locked_reg      <= locked_next;
      offset_reg      <= offset_next;
      cand_offset_reg <= cand_offset_next;
      cand_count_reg  <= cand_count_next;
      miss_count_reg  <= miss_count_next;
      if (lost_now) begin
        lost_toggle_reg <= !lost_toggle_reg;
      end
    end
  end

  // WORD EXTRACTION
  // Byte i of the previous cycle and byte 8 + i of the current one form a
  // 16-byte window, and the two words of a cycle start at bytes 4 and 8
  // plus the offset.
  wire [2*`YSL_PHY_W-1:0] window_data;
  wire [2*`YSL_PHY_K_W-1:0] window_k;
  wire [2*`YSL_PHY_K_W-1:0] window_err;
  wire [`YSL_WORD_W-1:0] ext_data[0:1];
  wire [`YSL_KFLAG_W-1:0] ext_k[0:1];
  wire [`YSL_KFLAG_W-1:0] ext_err[0:1];

  assign window_data = {cur_data_reg, prev_data_reg};
  assign window_k    = {cur_k_reg, prev_k_reg};
  assign window_err  = {cur_err_reg, prev_err_reg};

  wire [3:0] first_byte;
  wire [3:0] second_byte;

  assign first_byte  = 4'd4 + {2'b00, word_offset_reg[0]};
  assign second_byte = 4'd8 + {2'b00, word_offset_reg[1]};
  assign ext_data[0] = window_data[first_byte*8+:`YSL_WORD_W];
  assign ext_data[1] = window_data[second_byte*8+:`YSL_WORD_W];
  assign ext_k[0]    = window_k[first_byte+:`YSL_KFLAG_W];
  assign ext_k[1]    = window_k[second_byte+:`YSL_KFLAG_W];
  assign ext_err[0]  = window_err[first_byte+:`YSL_KFLAG_W];
  assign ext_err[1]  = window_err[second_byte+:`YSL_KFLAG_W];

  // WORD STAGE
  reg                    word_valid_reg;
  reg [ `YSL_WORD_W-1:0] word_data_reg  [0:1];
  reg [`YSL_KFLAG_W-1:0] word_k_reg     [0:1];
  reg [             1:0] word_code_reg;

  always @(posedge gclk) begin
    if (status_clear) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= locked_reg && locked_next;
    end
  end

  always @(posedge gclk) begin
    word_data_reg[0] <= ext_data[0];
    word_data_reg[1] <= ext_data[1];
    word_k_reg[0]    <= ext_k[0];
    word_k_reg[1]    <= ext_k[1];
    word_code_reg    <= {|ext_err[1], |ext_err[0]};
  end

  // LANE WORDS AND STATUS
  // While this end is in its own link reset, an INIT word counts towards
  // initialization only if its echo shows that the far end has received this
  // end's new generation. Older INIT words still on the line would otherwise
  // bring the lane up before the far end has answered the reset. What was
  // received before the reset started is forgotten for the same reason.
  reg     [1:0] lane_word;
  reg     [1:0] bad_word;
  reg     [7:0] word_type;
  reg     [1:0] run_count_next;
  reg     [2:0] last_next;
  reg           init3_next;
  reg     [1:0] run_count_reg;
  reg     [2:0] last_reg;
  reg           init3_reg;
  reg           own_fresh_prev_reg;
  reg           echo_ok;

  integer       slot;

  always @(*) begin
    run_count_next = run_count_reg;
    last_next      = last_reg;
    init3_next     = init3_reg;
    if (own_fresh_sync && !own_fresh_prev_reg) begin
      run_count_next = 2'd0;
      last_next      = LAST_NONE;
      init3_next     = 1'b0;
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin
      lane_word[slot] = (word_k_reg[slot] == `YSL_K_CTRL) &&
          (word_data_reg[slot][7:0] == `YSL_KS_LANE);
      bad_word[slot] = word_code_reg[slot] ||
          ((word_k_reg[slot] != `YSL_K_CTRL) && (word_k_reg[slot] != `YSL_K_DATA));
      word_type = word_data_reg[slot][15:8];
      echo_ok = !own_fresh_sync || (word_data_reg[slot][16+FLAG_ECHO] == own_gen_sync);
      if (lane_word[slot] && !bad_word[slot] && echo_ok &&
          ((word_type == `YSL_LW_INIT1) || (word_type == `YSL_LW_INIT2) ||
           (word_type == `YSL_LW_INIT3))) begin
        if (run_count_next != 2'd2) begin
          run_count_next = run_count_next + 2'd1;
        end
        last_next  = word_type[2:0];
        init3_next = (word_type == `YSL_LW_INIT3);
      end else begin
        run_count_next = 2'd0;
        if (lane_word[slot] && !bad_word[slot] && (word_type == `YSL_LW_STANDBY)) begin
          last_next = LAST_STANDBY;
        end else if (lane_word[slot] && !bad_word[slot] && (word_type == `YSL_LW_FILL)) begin
          last_next = LAST_NONE;
        end
      end
    end
    // STANDBY is kept through the loss of the word stream, because the far
    // end powers down right after its STANDBY words and the core side must
    // still see them once the signal has gone.
    if (!word_valid_reg) begin
      run_count_next = 2'd0;
      init3_next     = 1'b0;
      if (last_next != LAST_STANDBY) begin
        last_next = LAST_NONE;
      end
    end
  end

  // FAR-END LINK RESETS
  // A fresh INIT word starts a link reset here only when it belongs to a
  // reset of the far end that this end has not answered. While this end is
  // in its own link reset, the lane keeps the generation of the far end's
  // INIT words, which is the reset being answered. After link up a fresh word
  // of that generation is a late word of the answered reset and is ignored,
  // until a data word or an INIT word without the fresh flag shows that the
  // far end is up. From then on every fresh INIT word is new.
  // INIT words carry no CRC, so a single corrupted flag byte can look like a
  // new reset. fresh_new rises only on the second of two INIT words in a row
  // that are both new, which a far end in reset always sends.
  localparam [1:0] FAR_UNKNOWN = 2'd0;  // the first generation seen counts as answered
  localparam [1:0] FAR_KNOWN = 2'd1;  // far_gen_reg is the answered generation
  localparam [1:0] FAR_UP = 2'd2;  // the far end is up

  reg     [1:0] far_state_reg;
  reg           far_gen_reg;
  reg           fresh_new_reg;
  reg           new_word_reg;  // the last INIT word received was new
  reg     [1:0] far_state_next;
  reg           far_gen_next;
  reg           fresh_new_next;
  reg           new_word_next;
  reg           word_new;
  reg     [7:0] far_type;
  reg           init_word;
  reg           core_word;
  reg           word_fresh;
  reg           word_gen;

  integer       far_slot;

  always @(*) begin
    far_state_next = far_state_reg;
    far_gen_next   = far_gen_reg;
    fresh_new_next = fresh_new_reg;
    new_word_next  = new_word_reg;
    if (own_fresh_sync && !own_fresh_prev_reg) begin
      far_state_next = FAR_UNKNOWN;
    end
    for (far_slot = 0; far_slot < 2; far_slot = far_slot + 1) begin
      far_type = word_data_reg[far_slot][15:8];
      init_word = lane_word[far_slot] && !bad_word[far_slot] &&
          ((far_type == `YSL_LW_INIT1) || (far_type == `YSL_LW_INIT2) ||
           (far_type == `YSL_LW_INIT3));
      // Only a valid data or control word shows that the far end is up. A
      // corrupted lane word with an unknown K symbol and no code error flag
      // must not, or the late fresh INIT word behind it starts a link reset.
      core_word = !bad_word[far_slot] && ((word_k_reg[far_slot] == `YSL_K_DATA) ||
          (word_data_reg[far_slot][7:0] == `YSL_KS_MARK) ||
          (word_data_reg[far_slot][7:0] == `YSL_KS_FRM) ||
          (word_data_reg[far_slot][7:0] == `YSL_KS_EDF) ||
          (word_data_reg[far_slot][7:0] == `YSL_KS_EBF) ||
          (word_data_reg[far_slot][7:0] == `YSL_KS_SCW));
      word_fresh = word_data_reg[far_slot][16+`YSL_LW_FLAG_FRESH];
      word_gen = word_data_reg[far_slot][16+FLAG_GEN];
      word_new = (far_state_next == FAR_UP) || (word_gen != far_gen_next);
      if (!word_valid_reg) begin
        fresh_new_next = 1'b0;
      end else if (init_word && own_fresh_sync) begin
        far_state_next = word_fresh ? FAR_KNOWN : FAR_UNKNOWN;
        far_gen_next   = word_gen;
        fresh_new_next = 1'b0;
        new_word_next  = 1'b0;
      end else if (init_word && !word_fresh) begin
        far_state_next = FAR_UP;
        fresh_new_next = 1'b0;
        new_word_next  = 1'b0;
      end else if (init_word && (far_state_next == FAR_UNKNOWN)) begin
        far_state_next = FAR_KNOWN;
        far_gen_next   = word_gen;
        fresh_new_next = 1'b0;
        new_word_next  = 1'b0;
      end else if (init_word) begin
        fresh_new_next = word_new && new_word_next;
        new_word_next  = word_new;
      end else begin
        fresh_new_next = 1'b0;
        new_word_next  = 1'b0;
        // Data while this end is in reset comes from a far end that has not
        // answered yet, unless its own fresh words were seen first.
        if (core_word && (!own_fresh_sync || (far_state_next == FAR_KNOWN))) begin
          far_state_next = FAR_UP;
        end
      end
    end
  end

  // CODE ERROR COUNT
  // One count per recovered clock cycle with a code error, so the Gray
  // count steps at most once per cycle of the slower clock. The flags are
  // taken per PHY cycle, from the input register that the second word of
  // the word stage started in, because the two words of a cycle straddle
  // two PHY cycles and would merge the errors of neighbouring cycles.
  reg  [3:0] err_count_reg;
  reg  [3:0] err_gray_reg;
  wire [3:0] err_count_next;
  wire       code_error;

  assign code_error     = word_valid_reg && (|prev_err_reg);
  assign err_count_next = err_count_reg + {3'd0, code_error};

  // STATUS REGISTERS
  // Every status bit leaves this domain straight from a flop.
  reg writing_reg;
  reg pair_reg;
  reg late_reg;
  reg init1_reg;
  reg standby_reg;

  always @(posedge gclk) begin
    if (status_clear) begin
      run_count_reg <= 2'd0;
      last_reg      <= LAST_NONE;
      init3_reg     <= 1'b0;
      pair_reg      <= 1'b0;
      late_reg      <= 1'b0;
      init1_reg     <= 1'b0;
      standby_reg   <= 1'b0;
      err_count_reg <= 4'd0;
      err_gray_reg  <= 4'd0;
      writing_reg   <= 1'b0;
    end else begin
      run_count_reg <= run_count_next;
      last_reg      <= last_next;
      init3_reg     <= init3_next;
      pair_reg      <= (run_count_next == 2'd2);
      late_reg      <= (last_next == LAST_INIT2) || (last_next == LAST_INIT3);
      init1_reg     <= (last_next == LAST_INIT1);
      standby_reg   <= (last_next == LAST_STANDBY);
      err_count_reg <= err_count_next;
      err_gray_reg  <= err_count_next ^ (err_count_next >> 1);
      writing_reg   <= active_sync && locked_reg && locked_next;
    end
  end

  // ECHO
  // The generation of the last INIT word received goes back to the far end
  // in this end's INIT words. It is kept while the lane sleeps, because the
  // far end's generation changes only with a fresh INIT word.
  reg     echo_reg;
  reg     echo_next;
  integer echo_slot;

  always @(*) begin
    echo_next = echo_reg;
    for (echo_slot = 0; echo_slot < 2; echo_slot = echo_slot + 1) begin
      if (word_valid_reg && lane_word[echo_slot] && !bad_word[echo_slot] &&
          ((word_data_reg[echo_slot][15:8] == `YSL_LW_INIT1) ||
           (word_data_reg[echo_slot][15:8] == `YSL_LW_INIT2) ||
           (word_data_reg[echo_slot][15:8] == `YSL_LW_INIT3))) begin
        echo_next = word_data_reg[echo_slot][16+FLAG_GEN];
      end
    end
  end

  always @(posedge gclk) begin
    if (!reset_copy[STATUS_RESET]) begin
      echo_reg <= 1'b0;
    end else begin
      echo_reg <= echo_next;
    end
  end

  always @(posedge gclk) begin
    if (status_clear) begin
      far_state_reg      <= FAR_UNKNOWN;
      far_gen_reg        <= 1'b0;
      own_fresh_prev_reg <= 1'b0;
      fresh_new_reg      <= 1'b0;
      new_word_reg       <= 1'b0;
    end else begin
      far_state_reg      <= far_state_next;
      far_gen_reg        <= far_gen_next;
      own_fresh_prev_reg <= own_fresh_sync;
      fresh_new_reg      <= fresh_new_next;
      new_word_reg       <= new_word_next;
    end
  end

  // FIFO WRITE
  wire [        1:0] keep;
  wire [ENTRY_W-1:0] entry[0:1];

  assign keep              = {word_valid_reg && !lane_word[1], word_valid_reg && !lane_word[0]};
  assign entry[0]          = {bad_word[0], word_k_reg[0], word_data_reg[0]};
  assign entry[1]          = {bad_word[1], word_k_reg[1], word_data_reg[1]};
  assign cc_flush          = !writing_reg;
  assign cc_num            = {1'b0, keep[0]} + {1'b0, keep[1]};
  assign cc_data           = keep[0] ? {entry[1], entry[0]} : {entry[1], entry[1]};

  // STATUS
  assign aligned           = locked_reg;
  assign align_lost_toggle = lost_toggle_reg;
  assign init_pair         = pair_reg;
  assign init_late         = late_reg;
  assign init3_seen        = init3_reg;
  assign init1_last        = init1_reg;
  assign standby_last      = standby_reg;
  assign fresh_new         = fresh_new_reg;
  assign far_gen           = echo_reg;
  assign writing           = writing_reg;
  assign run_echo          = run_echo_reg;
  assign heartbeat         = beat_count_reg[1];
  assign err_gray          = err_gray_reg;

endmodule
