// Bond RX: marker removal and checks, beat assembly and breaks.
`include "ysl_defs.vh"
module ysl_bond_rx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // receive set and its health
    input wire [`YSL_LANE_MASK_W-1:0] rx_set,
    input wire [  `YSL_NUM_LANES-1:0] lane_active,

    // lanes
    input  wire [              `YSL_NUM_LANES*3-1:0] ln_rx_avail,
    input  wire [    `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data,
    input  wire [  `YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k,
    input  wire [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err,
    output wire [              `YSL_NUM_LANES*3-1:0] ln_rx_pop,

    // beats to rxchk
    output wire                       rx_beat_valid,
    output wire [    `YSL_BEAT_W-1:0] rx_beat_data,
    output wire [  `YSL_BEAT_K_W-1:0] rx_beat_k,
    output wire [`YSL_BEAT_WORDS-1:0] rx_beat_err,
    output wire                       rx_break,
    output wire                       mark_error
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;
  localparam SLOTS = 7;
  localparam [`YSL_WORD_W+`YSL_KFLAG_W:0] NULL_ENTRY = {1'b0, `YSL_K_CTRL, `YSL_WORD_NULL};

  // SOURCE LANE
  // With a one-lane set the beat comes from the set's lane alone. Wider sets
  // deskew on markers across lanes before this point.
  reg  [1:0] source;
  wire       source_active;

  always @(*) begin
    casez (rx_set)
      4'b???1: source = 2'd0;
      4'b??10: source = 2'd1;
      4'b?100: source = 2'd2;
      default: source = 2'd3;
    endcase
  end

  assign source_active = lane_active[source];

  // BREAKS
  reg  active_prev_reg;
  wire lane_lost;
  wire break_now;
  wire bad_marker;

  assign lane_lost = active_prev_reg && !source_active;
  assign break_now = lane_lost || bad_marker;

  // POP STAGE
  // Every word at the head is taken at once. The assembly buffer has room
  // for a full pop in every cycle, so there is no back-pressure.
  wire [          2:0] avail;
  wire [          2:0] pop;
  reg  [          3:0] pop_valid_reg;
  reg  [ENTRY_W*4-1:0] pop_entry_reg;
  wire [ENTRY_W*4-1:0] pop_entry;

  assign avail = ln_rx_avail[source*3+:3];
  assign pop   = (source_active && !link_reset) ? avail : 3'd0;

  genvar lane;
  generate
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin : g_pop
      assign ln_rx_pop[lane*3+:3] = (source == lane) ? pop : 3'd0;
    end
  endgenerate

  genvar word;
  generate
    for (word = 0; word < `YSL_BEAT_WORDS; word = word + 1) begin : g_entry
      assign pop_entry[word*ENTRY_W+:ENTRY_W] = {
        ln_rx_err[source*`YSL_BEAT_WORDS+word],
        ln_rx_k[source*`YSL_BEAT_K_W+word*`YSL_KFLAG_W+:`YSL_KFLAG_W],
        ln_rx_data[source*`YSL_BEAT_W+word*`YSL_WORD_W+:`YSL_WORD_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      active_prev_reg <= 1'b0;
    end else begin
      active_prev_reg <= source_active;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset || break_now) begin
      pop_valid_reg <= 4'd0;
      pop_entry_reg <= {ENTRY_W * 4{1'b0}};
    end else begin
      pop_valid_reg <= (4'b1111 >> (3'd4 - pop));
      pop_entry_reg <= pop_entry;
    end
  end

  // MARKERS
  // A marker must name the receive set and carry the count after the last
  // one. The first marker after a break sets the count.
  reg     [        3:0] is_marker;
  reg     [        3:0] marker_ok;
  reg     [        7:0] marker_count;
  reg     [        7:0] count_expect_reg;
  reg                   count_valid_reg;
  reg     [ENTRY_W-1:0] entry;
  reg     [        2:0] marker_total;

  integer               slot;

  always @(*) begin
    marker_total = 3'd0;
    marker_count = 8'd0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      entry = pop_entry_reg[slot*ENTRY_W+:ENTRY_W];
      is_marker[slot] = pop_valid_reg[slot] && (entry[`YSL_WORD_W+:`YSL_KFLAG_W] == `YSL_K_CTRL) &&
          (entry[7:0] == `YSL_KS_MARK);
      marker_ok[slot] = !entry[ENTRY_W-1] && (entry[15:12] == `YSL_MARK_TAG) &&
          (entry[11:8] == rx_set) && (entry[31:24] == ~entry[15:8]) &&
          (!count_valid_reg || (entry[23:16] == count_expect_reg));
      if (is_marker[slot]) begin
        marker_total = marker_total + 3'd1;
        marker_count = entry[23:16];
      end
    end
  end

  assign bad_marker = (marker_total > 3'd1) || (|(is_marker & ~marker_ok));

  always @(posedge clk) begin
    if (!rst_n || link_reset || break_now) begin
      count_valid_reg  <= 1'b0;
      count_expect_reg <= 8'd0;
    end else if (marker_total != 3'd0) begin
      count_valid_reg  <= 1'b1;
      count_expect_reg <= marker_count + 8'd1;
    end
  end

  // ASSEMBLY BUFFER
  reg     [        2:0] fill_reg;
  reg     [        1:0] idle_reg;
  reg     [ENTRY_W-1:0] slot_reg   [0:SLOTS-1];
  reg     [ENTRY_W-1:0] slot_next  [0:SLOTS-1];
  reg     [        2:0] fill_next;
  reg     [        2:0] kept;
  reg     [        2:0] base;
  reg     [        3:0] keep;
  reg                   emit;
  reg                   emit_short;
  wire                  buffer_en;
  wire                  buffer_clk;

  integer               index;

  always @(*) begin
    keep       = pop_valid_reg & ~is_marker;
    emit       = (fill_reg >= 3'd4);
    emit_short = !emit && (fill_reg != 3'd0) && (idle_reg == 2'd2);
    base       = emit ? (fill_reg - 3'd4) : (emit_short ? 3'd0 : fill_reg);
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (emit && (index + 4 < SLOTS)) begin
        slot_next[index] = slot_reg[index+4];
      end else begin
        slot_next[index] = slot_reg[index];
      end
    end
    kept = 3'd0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (keep[slot]) begin
        slot_next[base+kept] = pop_entry_reg[slot*ENTRY_W+:ENTRY_W];
        kept = kept + 3'd1;
      end
    end
    fill_next = base + kept;
  end

  assign buffer_en = (|keep) || emit || emit_short || !rst_n;

  ysl_clock_gate #(
      .FLOPS(SLOTS * ENTRY_W)
  ) u_buffer_gate (
      .clk    (clk),
      .en     (buffer_en),
      .test_en(cg_test_en),
      .gclk   (buffer_clk)
  );

  always @(posedge buffer_clk) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      slot_reg[index] <= slot_next[index];
    end
  end

  // OUTPUT STAGE
  reg                       beat_valid_reg;
  reg [    `YSL_BEAT_W-1:0] beat_data_reg;
  reg [  `YSL_BEAT_K_W-1:0] beat_k_reg;
  reg [`YSL_BEAT_WORDS-1:0] beat_err_reg;
  reg                       break_reg;
  reg                       mark_error_reg;
  reg [        ENTRY_W-1:0] out_entry;
  reg [    `YSL_BEAT_W-1:0] out_data;
  reg [  `YSL_BEAT_K_W-1:0] out_k;
  reg [`YSL_BEAT_WORDS-1:0] out_err;

  always @(*) begin
    for (index = 0; index < `YSL_BEAT_WORDS; index = index + 1) begin
      out_entry = (fill_reg > index[2:0]) ? slot_reg[index] : NULL_ENTRY;
      out_data[index*`YSL_WORD_W+:`YSL_WORD_W] = out_entry[`YSL_WORD_W-1:0];
      out_k[index*`YSL_KFLAG_W+:`YSL_KFLAG_W] = out_entry[`YSL_WORD_W+:`YSL_KFLAG_W];
      out_err[index] = out_entry[ENTRY_W-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset || break_now) begin
      fill_reg <= 3'd0;
      idle_reg <= 2'd0;
    end else begin
      fill_reg <= fill_next;
      if (|pop_valid_reg) begin
        idle_reg <= 2'd0;
      end else if (idle_reg != 2'd2) begin
        idle_reg <= idle_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_data_reg  <= {`YSL_BEAT_W{1'b0}};
      beat_k_reg     <= {`YSL_BEAT_K_W{1'b0}};
      beat_err_reg   <= {`YSL_BEAT_WORDS{1'b0}};
      break_reg      <= 1'b0;
      mark_error_reg <= 1'b0;
    end else begin
      beat_valid_reg <= (emit || emit_short) && !link_reset && !break_now;
      beat_data_reg  <= out_data;
      beat_k_reg     <= out_k;
      beat_err_reg   <= out_err;
      break_reg      <= break_now && !link_reset;
      mark_error_reg <= bad_marker && !link_reset;
    end
  end

  assign rx_beat_valid = beat_valid_reg;
  assign rx_beat_data  = beat_data_reg;
  assign rx_beat_k     = beat_k_reg;
  assign rx_beat_err   = beat_err_reg;
  assign rx_break      = break_reg;
  assign mark_error    = mark_error_reg;

endmodule
