`include "ysl_defs.vh"
module ysl_vcbuf_sva #(
    parameter int RST_COPIES  = 1,
    parameter int LINK_COPIES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,
    input wire [`YSL_NUM_CH*64-1:0] s_axis_tdata,
    input wire [ `YSL_NUM_CH*8-1:0] s_axis_tkeep,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tlast,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tuser,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tvalid,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tready,
    input wire [`YSL_NUM_CH*64-1:0] m_axis_tdata,
    input wire [ `YSL_NUM_CH*8-1:0] m_axis_tkeep,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tlast,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tuser,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tvalid,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tready,
    input wire [63:0] s_bc_tdata,
    input wire s_bc_tvalid,
    input wire s_bc_tready,
    input wire [63:0] m_bc_tdata,
    input wire m_bc_tvalid,
    input wire m_bc_tready,
    input wire [15:0] cfg_tx_wait,
    input wire [               `YSL_NUM_CH-1:0] tx_ready,
    input wire [             `YSL_NUM_CH*7-1:0] tx_len,
    input wire frm_start,
    input wire [                           2:0] frm_start_chan,
    input wire [                           6:0] frm_start_len,
    input wire frm_rd_en,
    input wire [                           2:0] frm_rd_chan,
    input wire [                           2:0] frm_rd_num,
    input wire frm_rd_valid,
    input wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,
    input wire bc_tx_valid,
    input wire [63:0] bc_tx_data,
    input wire bc_tx_pop,
    input wire [`YSL_NUM_CH:0] fct_req,
    input wire fct_sent,
    input wire [          3:0] fct_sent_chan,
    input wire fct_rx_valid,
    input wire [          3:0] fct_rx_chan,
    input wire [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    input wire [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    input wire [               `YSL_BEAT_W-1:0] rxw_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    input wire rxb_valid,
    input wire [                          63:0] rxb_data,
    input wire [                10:0] tx_occupancy,
    input wire [`YSL_EVT_VCBUF_W-1:0] evt,
    // internal state
    input wire [RST_COPIES-1:0] rst_copies_n,
    input wire [LINK_COPIES-1:0] link_copies,
    input wire [`YSL_NUM_CH*4-1:0] stage_count,
    input wire [`YSL_NUM_CH*8-1:0] stage_held,
    input wire [`YSL_NUM_CH*4-1:0] ring_reserved,
    input wire [4:0] bc_tx_count,
    input wire [`YSL_NUM_CH*10-1:0] rx_avail
);

  localparam int NUM_CH = `YSL_NUM_CH;

  default clocking cb @(posedge clk);
  endclocking

  // vcbuf acts on registered copies of rst_n and link_reset, one cycle after
  // its ports
  // Nothing is checked before the first reset, because the state starts
  // random and the reset input itself comes from a flop in ysl_top.
  logic unit_reset;
  logic rst_copy_n;
  logic rst_seen = 1'b0;

  // Outputs of the previous cycle, as txfrm decided on them
  logic [  NUM_CH-1:0] tx_ready_q;
  logic [NUM_CH*7-1:0] tx_len_q;
  logic [    NUM_CH:0] fct_req_q;

  always_ff @(posedge clk) begin
    unit_reset <= rst_n && link_reset;
    rst_copy_n <= rst_n;
    if (!rst_n) rst_seen <= 1'b1;
    tx_ready_q <= tx_ready;
    tx_len_q   <= tx_len;
    fct_req_q  <= fct_req;
  end

  wire live = rst_seen && rst_n && rst_copy_n;

  // RESET COPIES
  assert property (disable iff (!rst_seen) (rst_copies_n == '0) || (rst_copies_n == '1))
  else $error("vcbuf: reset copies disagree");

  assert property (disable iff (!rst_seen) (link_copies == '0) || (link_copies == '1))
  else $error("vcbuf: link-reset copies disagree");

  assert property (disable iff (!rst_seen) rst_copies_n[0] == rst_copy_n)
  else $error("vcbuf: reset copy not one cycle behind rst_n");

  assert property (disable iff (!live) link_copies[0] == $past(link_reset))
  else $error("vcbuf: link-reset copy not one cycle behind link_reset");

  // PORTS IN RESET
  // The handshake flops take rst_n itself, so they are low in every cycle in
  // which the copies hold the logic in reset.
  assert property (disable iff (!rst_seen)
      !rst_copy_n |-> (s_axis_tready == '0) && (m_axis_tvalid == '0) && !s_bc_tready && !m_bc_tvalid)
  else $error("vcbuf: handshake output active while the logic is in reset");

  // FRAME SOURCE CONTRACT
  // txfrm decides on the outputs of one cycle and vcbuf sees the start in the
  // next, so the start carries the previous cycle's tx_len.
  assert property (disable iff (!live) frm_start |-> tx_ready_q[frm_start_chan])
  else $error("vcbuf: frm_start on a channel that was not ready");

  assert property (disable iff (!live)
      frm_start |-> frm_start_len == tx_len_q[frm_start_chan*7+:7])
  else $error("vcbuf: frm_start_len differs from the tx_len txfrm saw");

  assert property (disable iff (!live)
      frm_start |=> !(frm_start && (frm_start_chan == $past(frm_start_chan))))
  else $error("vcbuf: frame start on the stale tx_ready of the cycle after a start");

  assert property (disable iff (!live) frm_rd_en |-> (frm_rd_num >= 3'd1) && (frm_rd_num <= 3'd4))
  else $error("vcbuf: frm_rd_num out of range");

  assert property (disable iff (!live) frm_rd_en && !unit_reset |-> ##3 frm_rd_valid)
  else $error("vcbuf: read data not returned three cycles after frm_rd_en");

  assert property (disable iff (!live) frm_rd_valid |-> $past(frm_rd_en, 3))
  else $error("vcbuf: frm_rd_valid without a read");

  // BROADCAST SOURCE
  // bc_tx_valid is a flop, so it follows link_up a cycle late. txfrm pops in
  // the cycle after it takes the head and ignores bc_tx_valid in that cycle.
  assert property (disable iff (!live) bc_tx_valid |-> $past(link_up))
  else $error("vcbuf: broadcast offered while the link is down");

  assert property (disable iff (!live) bc_tx_pop |-> $past(bc_tx_valid))
  else $error("vcbuf: bc_tx_pop without a head offered in the cycle before");

  assert property (disable iff (!live) bc_tx_pop |=> !bc_tx_pop)
  else $error("vcbuf: bc_tx_pop taken on the stale bc_tx_valid after a pop");

  logic        bc_kept_reg;
  logic [63:0] bc_data_reg;

  always_ff @(posedge clk) begin
    bc_kept_reg <= rst_n && rst_copy_n && !unit_reset && bc_tx_valid && !bc_tx_pop;
    bc_data_reg <= bc_tx_data;
  end

  assert property (disable iff (!live) bc_kept_reg && bc_tx_valid |-> bc_tx_data == bc_data_reg)
  else $error("vcbuf: broadcast head changed without a pop");

  // TOKEN REQUESTS
  // txfrm sends a token on a request it saw, and never on the stale request
  // of the cycle after it sent one for that channel.
  assert property (disable iff (!live) fct_sent |-> fct_req_q[fct_sent_chan])
  else $error("vcbuf: token sent for channel %0d without a request", fct_sent_chan);

  assert property (disable iff (!live) fct_sent |=> !(fct_sent && (fct_sent_chan == $past(fct_sent_chan))))
  else $error("vcbuf: token sent on the stale request of the cycle after a token");

  // SKID AND STAGING LIMITS
  // A registered ready never lets in a beat that the staging ring or the
  // buffer cannot hold.
  assert property (disable iff (!live) bc_tx_count <= 5'd16)
  else $error("vcbuf: broadcast transmit FIFO beyond 16 messages");

  assert property (disable iff (!live) fct_req[NUM_CH] |-> $past(link_up) && !$past(unit_reset))
  else $error("vcbuf: broadcast token requested while the link is down");

  assert property (disable iff (!live) tx_occupancy <= 11'd1024)
  else $error("vcbuf: tx_occupancy above the buffer size");

  // RECEIVE WRITES
  function automatic int channels_in_beat(logic [3:0] valid, logic [11:0] chan);
    logic [7:0] seen = '0;
    int count = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (valid[slot] && !seen[chan[slot*3+:3]]) begin
        seen[chan[slot*3+:3]] = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  assert property (disable iff (!live) channels_in_beat(rxw_valid, rxw_chan) <= 2)
  else $error("vcbuf: receive writes of more than two channels in one cycle");

  // CREDIT MODELS
  // Far-end credit as txfrm sees it, and receive credit as the far end may
  // use it, both rebuilt from the ports alone. Received words are checked
  // in the cycle after they are offered, when vcbuf takes them from its input
  // register.
  logic [`YSL_BEAT_WORDS-1:0] rxw_valid_q;
  logic [`YSL_BEAT_WORDS*3-1:0] rxw_chan_q;

  always_ff @(posedge clk) begin
    rxw_valid_q <= rst_n ? rxw_valid : '0;
    rxw_chan_q  <= rxw_chan;
  end

  int far_credit[NUM_CH];
  int given[NUM_CH];
  int granted[NUM_CH];
  int held[NUM_CH];  // written and not yet delivered
  int bc_granted;
  logic over_model;
  logic [NUM_CH-1:0] over_prev;
  logic bc_over_model;

  always_ff @(posedge clk) begin
    if (!live) begin
      for (int c = 0; c < NUM_CH; c++) begin
        far_credit[c] <= 0;
        given[c] <= 0;
        granted[c] <= 0;
        held[c] <= 0;
      end
      bc_granted <= 0;
      over_model <= 1'b0;
      over_prev <= '0;
      bc_over_model <= 1'b0;
    end else begin
      automatic logic [NUM_CH-1:0] over = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        automatic int words = 0;
        automatic int credit = far_credit[c];
        automatic int open = given[c];
        automatic int grant = granted[c];
        automatic int stored = held[c];
        if (m_axis_tvalid[c] && m_axis_tready[c]) stored -= (m_axis_tkeep[c*8+4] ? 2 : 1);
        for (int slot = 0; slot < 4; slot++) begin
          if (rxw_valid_q[slot] && (rxw_chan_q[slot*3+:3] == c)) words++;
        end
        if (!unit_reset) begin
          if (frm_start && (frm_start_chan == c)) begin
            credit -= int'(frm_start_len);
            open += int'(frm_start_len);
          end
          if (fct_rx_valid && (fct_rx_chan == c)) credit += `YSL_TOKEN_WORDS;
          if (frm_rd_en && (frm_rd_chan == c)) open -= int'(frm_rd_num);
          if (words > grant) begin
            over[c] = 1'b1;
            stored += grant;
            grant = 0;
          end else begin
            stored += words;
            grant -= words;
          end
        end
        if (fct_sent && (fct_sent_chan == c)) grant += `YSL_TOKEN_WORDS;
        far_credit[c] <= unit_reset ? 0 : credit;
        given[c] <= unit_reset ? 0 : open;
        granted[c] <= unit_reset ? 0 : grant;
        held[c] <= stored;
      end
      over_model <= (over & ~over_prev) != '0;
      over_prev <= over;
      if (unit_reset) begin
        bc_granted <= 0;
        bc_over_model <= 1'b0;
      end else begin
        bc_over_model <= rxb_valid && (bc_granted == 0);
        bc_granted <= bc_granted - ((rxb_valid && (bc_granted != 0)) ? 1 : 0) +
            ((fct_sent && (fct_sent_chan == `YSL_BC_CH)) ? `YSL_BC_TOKEN_MSGS : 0);
      end
    end
  end

  assert property (disable iff (!live) evt[`YSL_EV_RX_OVERRUN] == over_model)
  else $error("vcbuf: receive overrun event differs from the credit model");

  assert property (disable iff (!live) evt[`YSL_EV_BC_OVERRUN] == bc_over_model)
  else $error("vcbuf: broadcast overrun event differs from the credit model");

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan++) begin : g_chan
      wire [6:0] len = tx_len[chan*7+:7];
      wire [7:0] keep = m_axis_tkeep[chan*8+:8];

      assert property (disable iff (!live) stage_count[chan*4+:4] <= 4'd8)
      else $error("vcbuf: channel %0d staging ring beyond 8 words", chan);

      assert property (disable iff (!live) stage_held[chan*8+:8] <= 8'd128)
      else $error("vcbuf: channel %0d holds more than 128 words", chan);

      assert property (disable iff (!live) ring_reserved[chan*4+:4] <= 4'd8)
      else $error("vcbuf: channel %0d output ring reserved beyond 8 words", chan);

      assert property (disable iff (!live) tx_ready[chan] |-> (len >= 7'd1) && (len <= 7'd64))
      else $error("vcbuf: channel %0d tx_len %0d out of range", chan, len);

      assert property (disable iff (!live) tx_ready[chan] |-> int'(len) <= far_credit[chan])
      else $error("vcbuf: channel %0d tx_len %0d above far-end credit", chan, len);

      assert property (disable iff (!live) far_credit[chan] >= 0 && given[chan] >= 0)
      else $error("vcbuf: channel %0d credit or read count negative", chan);

      // Words in the buffer, ring and output register count until they leave on the port
      assert property (disable iff (!live) granted[chan] + held[chan] <= `YSL_RX_BUF_WORDS)
      else $error("vcbuf: channel %0d granted %0d words with %0d held, beyond the receive buffer", chan,
                  granted[chan], held[chan]);

      // Space not yet granted, credit granted and words held account for the
      // whole channel buffer in every cycle, also across a link reset.
      assert property (disable iff (!live)
          int'(rx_avail[chan*10+:10]) + granted[chan] + held[chan] == `YSL_RX_BUF_WORDS)
      else $error("vcbuf: channel %0d free %0d, granted %0d and held %0d do not add up to the buffer", chan,
                  rx_avail[chan*10+:10], granted[chan], held[chan]);

      assert property (disable iff (!live) held[chan] >= 0)
      else $error("vcbuf: channel %0d delivered more words than it took", chan);

      assert property (disable iff (!live) fct_req[chan] |-> $past(link_up) && !$past(unit_reset))
      else $error("vcbuf: channel %0d token requested while the link is down", chan);

      // Explicit copies instead of $stable, because the output register
      // sits behind a clock gate and the sampled value of $stable can see it
      // after its update in Verilator.
      logic        held_reg;
      logic [73:0] beat_reg;
      wire  [73:0] beat = {m_axis_tdata[chan*64+:64], keep, m_axis_tlast[chan], m_axis_tuser[chan]};

      always_ff @(posedge clk) begin
        held_reg <= rst_n && m_axis_tvalid[chan] && !m_axis_tready[chan];
        beat_reg <= beat;
      end

      assert property (disable iff (!live) held_reg |-> m_axis_tvalid[chan] && (beat == beat_reg))
      else $error("vcbuf: channel %0d output beat changed while held", chan);

      assert property (disable iff (!live)
          m_axis_tvalid[chan] |-> (keep != 8'h00) && ((keep & (keep + 8'h01)) == 8'h00))
      else $error("vcbuf: channel %0d tkeep %h not contiguous", chan, keep);

      assert property (disable iff (!live) m_axis_tvalid[chan] && !m_axis_tlast[chan] |-> keep == 8'hFF)
      else $error("vcbuf: channel %0d partial beat without tlast", chan);

      assert property (disable iff (!live) m_axis_tvalid[chan] && m_axis_tuser[chan] |-> m_axis_tlast[chan])
      else $error("vcbuf: channel %0d error end without tlast", chan);
    end
  endgenerate

endmodule
