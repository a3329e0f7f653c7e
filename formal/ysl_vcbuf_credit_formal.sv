// Formal wrapper of the receive buffers and the credit they grant.
`include "ysl_defs.vh"
module ysl_vcbuf_credit_formal (
    input wire clk
);

  localparam NUM_CH = `YSL_NUM_CH;
  localparam BANKS = `YSL_BEAT_WORDS;
  localparam BANK_AW = 10;
  localparam COUNT_W = 12;
  localparam [COUNT_W-1:0] TOKEN = `YSL_TOKEN_WORDS;
  localparam [COUNT_W-1:0] BUFFER = `YSL_RX_BUF_WORDS;
  localparam [4:0] LINK_CYCLES = 5'd16;

  // CLOCK AND RESET
  // rst_n is low in the first two cycles. The unit's reset copies follow a
  // cycle later, so the checks start once both are high.
  logic [1:0] start_reg = 2'd0;

  always @(posedge clk) begin
    if (start_reg != 2'd2) start_reg <= start_reg + 2'd1;
  end

  wire  rst_n = (start_reg == 2'd2);
  logic rst_seen_reg;

  always @(posedge clk) rst_seen_reg <= rst_n;

  wire live = rst_n && rst_seen_reg;

  // FREE INPUTS
  (* anyseq *) wire                                   start_link;
  (* anyseq *) wire                                   link_up;
  (* anyseq *) wire  [                    NUM_CH-1:0] m_axis_tready;
  (* anyseq *) wire                                   fct_sent;
  (* anyseq *) wire  [                           3:0] fct_sent_chan;
  (* anyseq *) wire  [           `YSL_BEAT_WORDS-1:0] rxw_valid;
  (* anyseq *) wire  [         `YSL_BEAT_WORDS*3-1:0] rxw_chan;
  (* anyseq *) wire  [               `YSL_BEAT_W-1:0] rxw_data;
  (* anyseq *) wire  [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag;

  // A link reset lasts 16 cycles and can start in any cycle after the last.
  logic [4:0] link_count_reg;

  always @(posedge clk) begin
    if (!rst_n) link_count_reg <= 5'd0;
    else if (link_count_reg != 5'd0) link_count_reg <= link_count_reg - 5'd1;
    else if (start_link) link_count_reg <= LINK_CYCLES;
  end

  wire link_reset = (link_count_reg != 5'd0);

  // DUT
  wire [  NUM_CH*64-1:0] m_axis_tdata;
  wire [   NUM_CH*8-1:0] m_axis_tkeep;
  wire [     NUM_CH-1:0] m_axis_tlast;
  wire [     NUM_CH-1:0] m_axis_tuser;
  wire [     NUM_CH-1:0] m_axis_tvalid;
  wire [     NUM_CH-1:0] fct_req;
  wire                   rx_overrun;

  ysl_vcbuf_rx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (1'b0),
      .link_reset   (link_reset),
      .link_up      (link_up),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .fct_req      (fct_req),
      .fct_sent     (fct_sent),
      .fct_sent_chan(fct_sent_chan),
      .rxw_valid    (rxw_valid),
      .rxw_chan     (rxw_chan),
      .rxw_data     (rxw_data),
      .rxw_tag      (rxw_tag),
      .rx_overrun   (rx_overrun)
  );

  // NEIGHBOUR CONTRACTS
  // txfrm sends a token only on a request it saw in the cycle before, and
  // never on the stale request of the cycle after a token for that channel.
  // It sends nothing while its own reset copies are low.
  // rxchk writes at most two channels in one cycle.
  logic [NUM_CH-1:0] fct_req_q;
  logic              fct_sent_q;
  logic [       3:0] fct_sent_chan_q;
  logic [       7:0] chan_seen;

  always @(posedge clk) begin
    fct_req_q       <= fct_req;
    fct_sent_q      <= fct_sent;
    fct_sent_chan_q <= fct_sent_chan;
  end

  // Two channels in the unit's input register, which every bank copy must hold
  logic       two_staged;
  logic [7:0] staged_seen;

  always @* begin
    two_staged  = 1'b0;
    staged_seen = 8'd0;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      if (u_dut.in_valid_reg[slot]) staged_seen[u_dut.in_chan_reg[slot*3+:3]] = 1'b1;
    end
    for (int slot = 1; slot < `YSL_BEAT_WORDS; slot++) begin
      for (int other = 0; other < slot; other++) begin
        if (u_dut.in_valid_reg[slot] && u_dut.in_valid_reg[other] &&
            (u_dut.in_chan_reg[slot*3+:3] != u_dut.in_chan_reg[other*3+:3])) begin
          two_staged = 1'b1;
        end
      end
    end
    if (live) begin
      two_channel_copies : assert (u_dut.two_chan_copy == {BANKS{two_staged}});
      two_channels_staged : assert ($countones(staged_seen) <= 2);
    end
  end

  always @* begin
    chan_seen = 8'd0;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      if (rxw_valid[slot]) chan_seen[rxw_chan[slot*3+:3]] = 1'b1;
    end
    if (fct_sent && !fct_sent_chan[3]) begin
      assume (fct_req_q[fct_sent_chan[2:0]]);
      assume (!(fct_sent_q && (fct_sent_chan_q == fct_sent_chan)));
    end
    assume ($countones(chan_seen) <= 2);
    if (!live) assume (!fct_sent);
  end

  // LINK STAGES
  // The unit acts on a copy of link_reset one cycle late, and its writes
  // reach the RAM pins one cycle after the credit check. A pin write made
  // while the check was in a link reset is the cut of an open packet.
  logic link_1_reg;
  logic link_2_reg;
  logic link_3_reg;

  always @(posedge clk) begin
    link_1_reg <= rst_n && link_reset;
    link_2_reg <= rst_n && link_1_reg;
    link_3_reg <= rst_n && link_2_reg;
  end

  // The cycle in which rst_n rises still has every copy in reset
  wire boot = (start_reg == 2'd2) && !rst_seen_reg;

  always @* begin
    if (boot) begin
      reset_pins : assert (!u_dut.l1_valid_reg && !u_dut.l2_valid_reg && u_dut.wa_en_reg == '0 &&
          u_dut.rb_en_reg == '0);
      reset_start : assert (u_dut.rst_copy_n == '0 && link_count_reg == 5'd0 &&
          !link_1_reg && !link_2_reg && !link_3_reg && u_dut.link_copy == '0);
    end
    if (start_reg == 2'd1) begin
      reset_held : assert (u_dut.rst_copy_n == '0 && link_count_reg == 5'd0 && !link_1_reg && !link_2_reg &&
          !link_3_reg);
    end
    if (start_reg != 2'd0) start_bound : assert (start_reg != 2'd3 && link_count_reg <= LINK_CYCLES);
  end

  // Link reset runs last 16 cycles, and the unit's copies follow link_reset by one
  wire [3:0] link_window = {link_reset, link_1_reg, link_2_reg, link_3_reg};

  always @* begin
    if (live) begin
      link_copies : assert (u_dut.link_copy == {(NUM_CH + 1) {link_1_reg}});
      link_count_bound : assert (link_count_reg <= LINK_CYCLES);
      case (link_count_reg)
        5'd0:
        link_runs_idle :
        assert (link_window == 4'b0111 || link_window == 4'b0011 || link_window == 4'b0001 ||
                link_window == 4'b0000);
        5'd16:
        link_runs_start :
        assert (link_window == 4'b1011 || link_window == 4'b1001 || link_window == 4'b1000);
        5'd15: link_runs_second : assert (link_window == 4'b1100 || link_window == 4'b1101);
        5'd14: link_runs_third : assert (link_window == 4'b1110);
        default: link_runs_long : assert (link_window == 4'b1111);
      endcase
      reset_copies : assert (&u_dut.rst_copy_n);
    end
  end

  // CHANNELS
  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_chan
      localparam [2:0] CHAN = chan;

      logic [        2:0] offer;
      logic [        2:0] pin_words;
      logic [        1:0] axi_words;
      logic               sent;
      logic [        2:0] offer_1_reg;
      logic [        2:0] offer_2_reg;
      logic               sent_1_reg;
      logic [COUNT_W-1:0] balance_reg;  // granted and not written, as seen at the pins
      logic [COUNT_W-1:0] stored_reg;  // written at the pins and not delivered
      logic [COUNT_W-1:0] expected;

      always @* begin
        offer = 3'd0;
        for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
          if (rxw_valid[slot] && (rxw_chan[slot*3+:3] == CHAN)) offer = offer + 3'd1;
        end
        pin_words = 3'd0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (u_dut.wa_en_reg[bank] && (u_dut.wa_addr_reg[bank*BANK_AW+7+:3] == CHAN)) begin
            pin_words = pin_words + 3'd1;
          end
          if (u_dut.rb_en_reg[bank] && u_dut.rb_we_reg[bank] &&
              (u_dut.rb_addr_reg[bank*BANK_AW+7+:3] == CHAN)) begin
            pin_words = pin_words + 3'd1;
          end
        end
        axi_words = !(m_axis_tvalid[chan] && m_axis_tready[chan]) ? 2'd0 :
            m_axis_tkeep[chan*8+4] ? 2'd2 : 2'd1;
        sent = fct_sent && (fct_sent_chan == {1'b0, CHAN});
        expected = ({9'd0, offer_2_reg} < balance_reg) ? {9'd0, offer_2_reg} : balance_reg;
      end

      always @(posedge clk) sent_1_reg <= sent;

      // GHOST COUNTS
      // A token sent in cycle s covers the words checked from s + 1, which
      // reach the pins in s + 2.
      always @(posedge clk) begin
        if (!live) begin
          offer_1_reg <= 3'd0;
          offer_2_reg <= 3'd0;
          balance_reg <= '0;
          stored_reg  <= '0;
        end else begin
          offer_1_reg <= offer;
          offer_2_reg <= offer_1_reg;
          balance_reg <= link_2_reg ? '0 : balance_reg + (sent_1_reg ? TOKEN : '0) - {9'd0, pin_words};
          stored_reg  <= stored_reg + (link_2_reg ? '0 : {9'd0, pin_words}) - {10'd0, axi_words};
        end
      end

      // PROPERTIES
      always @* begin
        if (live) begin
          if (!link_2_reg) begin
            within_credit : assert ({9'd0, pin_words} <= balance_reg);
            written_as_offered : assert ({9'd0, pin_words} == expected);
          end
          space_covers_credit : assert (stored_reg + balance_reg <= BUFFER);
        end
      end

      // A refusal beyond credit and a write on fresh credit are reached
      always @* begin
        if (live && !link_2_reg) begin
          refused_beyond_credit : cover ({9'd0, offer_2_reg} > balance_reg);
          written_on_token : cover (pin_words != 3'd0 && balance_reg == TOKEN);
        end
      end

      // HELPER INVARIANTS
      // The unit's own counts against the ghosts, so the proof is inductive
      wire [ 9:0] avail = u_dut.g_chan[chan].avail_reg;
      wire [ 9:0] outstanding = u_dut.g_chan[chan].outstanding_reg;
      wire [ 9:0] in_ram = u_dut.g_chan[chan].in_ram_reg;
      wire [ 2:0] written = u_dut.written_num_reg[chan*3+:3];
      wire [ 3:0] held = u_dut.g_chan[chan].held;
      wire [ 3:0] reserved = u_dut.g_chan[chan].u_out.reserved_reg;
      wire [ 3:0] landed = u_dut.g_chan[chan].u_out.count_reg;
      wire [ 1:0] out_words = u_dut.g_chan[chan].u_out.out_words_reg;
      wire        out_valid = u_dut.g_chan[chan].u_out.out_valid_reg;
      logic [2:0] staged;  // words of this channel in the unit's input register

      always @* begin
        staged = 3'd0;
        for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
          if (u_dut.in_valid_reg[slot] && (u_dut.in_chan_reg[slot*3+:3] == CHAN)) staged = staged + 3'd1;
        end
      end
      wire [ 2:0] flight_1 = (u_dut.l1_valid_reg && (u_dut.l1_chan_reg == CHAN)) ? u_dut.l1_num_reg : 3'd0;
      wire [ 2:0] flight_2 = (u_dut.l2_valid_reg && (u_dut.l2_chan_reg == CHAN)) ? u_dut.l2_num_reg : 3'd0;

      always @* begin
        if (boot) begin
          reset_values : assert (avail == BUFFER[9:0] && outstanding == 10'd0 && in_ram == 10'd0 &&
              written == 3'd0 && reserved == 4'd0 && landed == 4'd0 && out_words == 2'd0 && !out_valid);
        end
        if (live) begin
          offer_stage : assert (offer_1_reg == staged);
          sent_stage : assert (sent_1_reg == (fct_sent_q && (fct_sent_chan_q == {1'b0, CHAN})));
          sum_is_buffer : assert ({2'd0, avail} + {2'd0, outstanding} + {2'd0, in_ram} +
              {9'd0, written} + {8'd0, held} == BUFFER);
          stored_in_unit : assert (stored_reg == {2'd0, in_ram} + {8'd0, held});
          if (!link_2_reg) begin
            balance_in_unit : assert (balance_reg + (sent_1_reg ? TOKEN : '0) ==
                {2'd0, outstanding} + {9'd0, written});
          end else begin
            link_clears_credit : assert (outstanding == 10'd0 && written == 3'd0);
          end
          if (link_2_reg && link_3_reg) link_clears_balance : assert (balance_reg == '0);
          ring_flight : assert ({1'b0, reserved} == {1'b0, landed} + {2'd0, flight_1} + {2'd0, flight_2});
          ring_bound : assert (reserved <= 4'd8);
          room_bound : assert (!(flight_1 != 3'd0 || flight_2 != 3'd0) || (flight_1 <= 3'd4 && flight_2 <= 3'd4));
          space_bound : assert (avail <= BUFFER[9:0] && outstanding <= BUFFER[9:0] && in_ram <= BUFFER[9:0]);
          if (link_2_reg) link_stops_request : assert (!fct_req[chan]);
          if (link_3_reg) link_stops_seen_request : assert (!fct_req_q[chan]);
          request_covered : assert (!fct_req[chan] || avail >= TOKEN[9:0]);
          if (fct_req_q[chan] && !sent_1_reg && !link_2_reg) begin
            request_still_covered : assert (avail >= TOKEN[9:0]);
          end
          out_words_valid : assert (out_valid ? ((out_words != 2'd0) &&
              (out_words == (u_dut.g_chan[chan].u_out.out_keep_reg[4] ? 2'd2 : 2'd1))) :
              (out_words == 2'd0));
          if (!link_2_reg) written_pins : assert (written == pin_words);
        end
      end
    end
  endgenerate

endmodule
