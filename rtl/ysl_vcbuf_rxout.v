// Receive word ring and AXI beat output of one channel.
`include "ysl_defs.vh"
module ysl_vcbuf_rxout (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,
    input wire cg_test_en,

    // fetch from the buffer
    input  wire            issue,
    input  wire [     2:0] issue_num,
    output wire            room,
    input  wire            land,
    input  wire [     2:0] land_slot,
    input  wire [     2:0] land_num,
    input  wire [4*36-1:0] land_data,
    output wire [     3:0] held,
    output wire [     1:0] delivered,

    // cut packet end at a link reset
    input wire       cut,
    input wire [2:0] cut_slot,

    // AXI4-Stream out
    output wire [63:0] m_tdata,
    output wire [ 7:0] m_tkeep,
    output wire        m_tlast,
    output wire        m_tuser,
    output wire        m_tvalid,
    input  wire        m_tready
);

  localparam ENTRY_W = `YSL_TAG_W + `YSL_WORD_W;
  localparam RING_DEPTH = 8;
  localparam [3:0] FETCH_LIMIT = 4'd4;

  // RING
  reg [2:0] head_reg;
  (* keep *) reg [2:0] first_low_reg;  // copies of head_reg, one per half of each word mux
  (* keep *) reg [2:0] first_high_reg;
  (* keep *) reg [2:0] second_low_reg;  // head_reg + 1
  (* keep *) reg [2:0] second_high_reg;
  reg [3:0] count_reg;  // landed and not delivered
  reg [3:0] reserved_reg;  // fetched and not delivered
  wire [ENTRY_W-1:0] ring_entry[0:RING_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < RING_DEPTH; entry = entry + 1) begin : g_ring
      localparam [2:0] SLOT = entry;

      wire [        2:0] distance = SLOT - land_slot;
      wire               load = land && ({1'b0, distance} < {1'b0, land_num});
      wire               mark = cut && (cut_slot == SLOT);
      wire               entry_clk;
      reg  [ENTRY_W-1:0] entry_reg;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_gate (
          .clk    (clk),
          .en     (load || mark),
          .test_en(cg_test_en),
          .gclk   (entry_clk)
      );

      // A cut sets last and error end on the newest word of the packet.
      always @(posedge entry_clk) begin
        if (load) begin
          entry_reg <= land_data[(entry%4)*ENTRY_W+:ENTRY_W];
        end else begin
          entry_reg <= entry_reg | {2'b11, {(ENTRY_W - 2) {1'b0}}};
        end
      end

      assign ring_entry[entry] = entry_reg;
    end
  endgenerate

  // BEAT FORMING
  localparam LOW_W = ENTRY_W / 2;

  wire [ENTRY_W-1:0] first = {
    ring_entry[first_high_reg][ENTRY_W-1:LOW_W], ring_entry[first_low_reg][LOW_W-1:0]
  };
  wire [ENTRY_W-1:0] second = {
    ring_entry[second_high_reg][ENTRY_W-1:LOW_W], ring_entry[second_low_reg][LOW_W-1:0]
  };
  wire [`YSL_TAG_W-1:0] first_tag = first[ENTRY_W-1:`YSL_WORD_W];
  wire [`YSL_TAG_W-1:0] second_tag = second[ENTRY_W-1:`YSL_WORD_W];

  function automatic [3:0] byte_mask;
    input [1:0] valid_bytes;
    begin
      case (valid_bytes)
        2'd0:    byte_mask = 4'b0001;
        2'd1:    byte_mask = 4'b0011;
        2'd2:    byte_mask = 4'b0111;
        default: byte_mask = 4'b1111;
      endcase
    end
  endfunction

  reg       beat_ok;
  reg       beat_pair;
  reg [7:0] beat_keep;
  reg       beat_last;
  reg       beat_user;

  always @(*) begin
    beat_ok   = 1'b0;
    beat_pair = 1'b1;
    beat_keep = 8'hFF;
    beat_last = 1'b0;
    beat_user = 1'b0;
    if ((count_reg != 4'd0) && first_tag[`YSL_TAG_LAST]) begin
      beat_ok   = 1'b1;
      beat_pair = 1'b0;
      beat_keep = {4'h0, byte_mask(first_tag[`YSL_TAG_VB_HI:`YSL_TAG_VB_LO])};
      beat_last = 1'b1;
      beat_user = first_tag[`YSL_TAG_ERR];
    end else if ((count_reg >= 4'd2) && second_tag[`YSL_TAG_LAST]) begin
      beat_ok   = 1'b1;
      beat_keep = {byte_mask(second_tag[`YSL_TAG_VB_HI:`YSL_TAG_VB_LO]), 4'hF};
      beat_last = 1'b1;
      beat_user = second_tag[`YSL_TAG_ERR];
    end else if (count_reg >= 4'd3) begin
      // A beat that does not end its packet waits for the next word, so a
      // link reset can still end the packet on it.
      beat_ok = 1'b1;
    end
  end

  // OUTPUT REGISTER
  reg        out_valid_reg;
  reg  [1:0] out_words_reg;  // words in the output register
  wire       out_take = out_valid_reg && m_tready;
  wire       out_load = beat_ok && (!out_valid_reg || m_tready);
  wire [3:0] used = !out_load ? 4'd0 : beat_pair ? 4'd2 : 4'd1;
  wire [3:0] landed = land ? {1'b0, land_num} : 4'd0;
  wire [3:0] issued = issue ? {1'b0, issue_num} : 4'd0;
  wire [2:0] head_next = head_reg + used[2:0];
  wire [3:0] reserved_next = reserved_reg + issued - used;
  wire [1:0] out_words_next = out_load ? used[1:0] : out_take ? 2'd0 : out_words_reg;

  // HEAD COPIES
  // Each half of the two 8:1 word muxes takes its own registered copy of the
  // head, the second one already incremented. The copies are kept apart because
  // synthesis would merge identical flops.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) first_low_reg <= 3'd0;
    else first_low_reg <= head_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) first_high_reg <= 3'd0;
    else first_high_reg <= head_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) second_low_reg <= 3'd1;
    else second_low_reg <= head_next + 3'd1;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) second_high_reg <= 3'd1;
    else second_high_reg <= head_next + 3'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= 3'd0;
      count_reg     <= 4'd0;
      reserved_reg  <= 4'd0;
      out_words_reg <= 2'd0;
    end else begin
      head_reg      <= head_next;
      count_reg     <= count_reg + landed - used;
      reserved_reg  <= reserved_next;
      out_words_reg <= out_words_next;
    end
  end

  // The valid is reset by the unit's reset input, one cycle ahead of the
  // ring, so it is low in every cycle in which the ring is in reset.
  always @(posedge clk) begin
    if (!port_rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= beat_ok || (out_valid_reg && !m_tready);
  end

  wire        out_clk;
  reg  [63:0] out_data_reg;
  reg  [ 7:0] out_keep_reg;
  reg         out_last_reg;
  reg         out_user_reg;

  ysl_clock_gate #(
      .FLOPS(74)
  ) u_out_gate (
      .clk    (clk),
      .en     (out_load),
      .test_en(cg_test_en),
      .gclk   (out_clk)
  );

  always @(posedge out_clk) begin
    out_data_reg <= {beat_pair ? second[`YSL_WORD_W-1:0] : 32'd0, first[`YSL_WORD_W-1:0]};
    out_keep_reg <= beat_keep;
    out_last_reg <= beat_last;
    out_user_reg <= beat_user;
  end

  // FREED SPACE
  // Return space to the token count only when a word leaves on the AXI port.
  // Counting it at the fetch let a stopped sink hold up to ten words beyond
  // the credit its channel had granted.
  assign held      = reserved_reg + {2'd0, out_words_reg};
  assign delivered = out_take ? out_words_reg : 2'd0;

  assign room      = reserved_reg <= FETCH_LIMIT;
  assign m_tdata   = out_data_reg;
  assign m_tkeep   = out_keep_reg;
  assign m_tlast   = out_last_reg;
  assign m_tuser   = out_user_reg;
  assign m_tvalid  = out_valid_reg;

endmodule
