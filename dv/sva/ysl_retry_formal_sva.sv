// Properties of the retry proofs, as concurrent assertions for simulation.
`include "ysl_defs.vh"
module ysl_retry_formal_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_reset,
    input logic [  `YSL_BEAT_WORDS-1:0] st_wr_en,
    input logic [`YSL_BEAT_ENTRY_W-1:0] st_wr_entry,
    input logic                         st_bc_wr,
    input logic                         st_fct_wr,
    input logic [                  1:0] item_valid,
    input logic [                  3:0] item_kind,
    input logic [     2*`YSL_SEQ_W-1:0] item_seq,
    input logic [                  2:0] st_pend_items,
    input logic [                 10:0] st_pend_data,
    input logic                         st_room_data,
    input logic                         st_room_bc,
    input logic                         st_room_fct,
    input logic                         p_tx,
    input logic                         fb_valid,
    input logic                         fb_pol,
    input logic [       `YSL_SEQ_W-1:0] fb_seq,
    input logic                         rp_req,
    input logic                         rp_start,
    input logic                         rp_active,
    input logic                         rp_valid,
    input logic [`YSL_BEAT_ENTRY_W-1:0] rp_data,
    input logic [                  2:0] rp_num,
    input logic                         rp_ready,
    input logic [       `YSL_SEQ_W-1:0] outstanding,
    input logic [       `YSL_SEQ_W-1:0] acked,
    input logic [       `YSL_SEQ_W-1:0] last_rep,
    input logic                         free_busy,
    input logic                         take_fb,
    input logic                         take_pol,
    input logic [                 10:0] data_wr,
    input logic [                 10:0] data_free,
    input logic [                  4:0] bc_wr,
    input logic [                  4:0] bc_free,
    input logic [                  6:0] fct_wr,
    input logic [                  6:0] fct_free
);

  wire link_clear = !rst_n || link_reset;
  wire [6:0] rep_out = last_rep - acked;
  wire [10:0] data_used = data_wr - data_free;

  // GHOST STORE POINTERS
  // Pointers after every reported item, rebuilt from the framer's writes
  logic [10:0] data_after[128];
  logic [4:0] bc_after[128];
  logic [6:0] fct_after[128];
  logic [1:0] seen[128];  // feedback of each polarity named the item
  logic [10:0] ghost_wr;
  logic [10:0] ghost_rep;
  logic [4:0] ghost_bc;
  logic [6:0] ghost_fct;
  logic [10:0] end_after;

  always_comb begin
    end_after = ghost_rep;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      if (st_wr_en[slot] && st_wr_entry[slot*36+32+:4] == `YSL_K_CTRL &&
          st_wr_entry[slot*36+:8] == `YSL_KS_EDF) begin
        end_after = ghost_wr + 11'(slot) + 11'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_clear) begin
      ghost_wr <= '0;
      ghost_rep <= '0;
      ghost_bc <= '0;
      ghost_fct <= '0;
      data_after[0] <= '0;
      bc_after[0] <= '0;
      fct_after[0] <= '0;
      for (int seq = 0; seq < 128; seq++) seen[seq] <= 2'b00;
    end else begin
      ghost_wr <= ghost_wr + 11'($countones(st_wr_en));
      ghost_rep <= end_after;
      ghost_bc <= ghost_bc + 5'(st_bc_wr);
      ghost_fct <= ghost_fct + 7'(st_fct_wr);
      if (item_valid[0]) begin
        data_after[item_seq[6:0]] <= (item_kind[1:0] == `YSL_ITEM_DATA) ? end_after : ghost_rep;
        bc_after[item_seq[6:0]] <= ghost_bc + 5'(item_kind[1:0] == `YSL_ITEM_BC);
        fct_after[item_seq[6:0]] <= ghost_fct + 7'(item_kind[1:0] == `YSL_ITEM_FCT);
      end
      if (item_valid[1]) begin
        data_after[item_seq[13:7]] <= end_after;
        bc_after[item_seq[13:7]] <= ghost_bc + 5'(st_bc_wr);
        fct_after[item_seq[13:7]] <= ghost_fct + 7'(st_fct_wr);
      end
      if (fb_valid) seen[fb_seq][fb_pol] <= 1'b1;
    end
  end

  // Store use counted from the port, with writes still in the intake stage
  wire [10:0] port_data_used = ghost_wr - data_free;
  wire [4:0] port_bc_used = ghost_bc - bc_free;
  wire [6:0] port_fct_used = ghost_fct - fct_free;

  // (1) FREES
  logic clear_prev = 1'b1;
  logic [6:0] acked_prev;

  always_ff @(posedge clk) begin
    clear_prev <= link_clear;
    acked_prev <= acked;
  end

  wire acked_moved = !link_clear && !clear_prev && acked != acked_prev;

  a_formal_free_in_range :
  assert property (@(posedge clk) acked_moved |-> 7'(acked - $past(acked)) <= $past(rep_out));

  a_formal_free_covered :
  assert property (@(posedge clk) acked_moved |-> seen[acked][$past(p_tx)]);

  a_formal_free_exact :
  assert property (@(posedge clk) disable iff (link_clear)
                   !$past(link_clear) && !free_busy |->
                   data_free == data_after[acked] && bc_free == bc_after[acked] &&
                   fct_free == fct_after[acked]);

  // (3) WINDOW AND ROOM
  a_formal_window :
  assert property (@(posedge clk) disable iff (link_clear)
                   rep_out <= 7'd63 && outstanding <= 7'd63);

  a_formal_stores :
  assert property (@(posedge clk) disable iff (link_clear)
                   port_data_used <= 11'd1024 && port_bc_used <= 5'd16 && port_fct_used <= 7'd64);

  a_formal_store_pointer :
  assert property (@(posedge clk) disable iff (link_clear)
                   !$past(link_clear) |-> data_wr == 11'($past(ghost_wr)) &&
                   bc_wr == 5'($past(ghost_bc)) && fct_wr == 7'($past(ghost_fct)));

  a_formal_room_window :
  assert property (@(posedge clk) disable iff (link_clear)
                   7'(rep_out + 7'(st_pend_items)) > 7'd61 |=>
                   !st_room_data && !st_room_bc && !st_room_fct);

  a_formal_room_data :
  assert property (@(posedge clk) disable iff (link_clear)
                   port_data_used + st_pend_data > 11'd884 |=> !st_room_data);

  // (4) WRONG POLARITY
  a_formal_wrong_polarity :
  assert property (@(posedge clk) disable iff (link_clear)
                   take_fb && take_pol != p_tx |=> link_clear ||
                   (acked == $past(acked) && !free_busy && rp_req == $past(rp_req) &&
                    p_tx == $past(p_tx)));

  // (2) REPLAY ORDER
  // Items close with EDF, EBF or an FCT; each is the next one, or lies past items an ACK
  // has freed, and the replay ends on the newest item unless everything is acknowledged.
  logic [6:0] base;
  logic [6:0] last_seq;
  logic any_item;
  logic bad;
  logic [6:0] walk_seq;
  logic walk_any;

  always_comb begin
    logic [35:0] entry;
    logic closes;
    logic [6:0] seq;
    walk_seq = last_seq;
    walk_any = any_item;
    bad = 1'b0;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      entry = rp_data[slot*36+:36];
      closes = 1'b0;
      seq = 7'd0;
      if (entry[35:32] == `YSL_K_CTRL && (entry[7:0] == `YSL_KS_EDF || entry[7:0] == `YSL_KS_EBF)) begin
        closes = 1'b1;
        seq = entry[14:8];
      end else if (entry[35:32] == `YSL_K_CTRL && entry[7:0] == `YSL_KS_SCW) begin
        closes = 1'b1;
        seq = entry[22:16];
      end
      if (slot < int'(rp_num) && closes) begin
        if (!(walk_any && seq == walk_seq + 7'd1) &&
            7'(seq - 7'd1 - base) > 7'(acked - base)) bad = 1'b1;
        if (walk_any && 7'(seq - base) <= 7'(walk_seq - base)) bad = 1'b1;
        if (seq == base || 7'(seq - base) > 7'(last_rep - base)) bad = 1'b1;
        walk_seq = seq;
        walk_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_clear || rp_start) begin
      base <= acked;
      last_seq <= '0;
      any_item <= 1'b0;
    end else if (rp_valid && rp_ready) begin
      last_seq <= walk_seq;
      any_item <= walk_any;
    end
  end

  a_formal_replay_order :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_valid && rp_ready && !$past(link_clear) |-> !bad);

  a_formal_replay_complete :
  assert property (@(posedge clk) disable iff (link_clear)
                   !$past(link_clear) && $fell(rp_active) |->
                   acked == last_rep || (any_item && last_seq == last_rep));

  // (4) POLARITY OF THE REPLAY
  a_formal_replay_toggles :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_start && !$past(link_clear) |=> link_clear || p_tx != $past(p_tx));

  a_formal_replay_holds_pol :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_active && $past(rp_active) && !$past(rp_start) |-> $stable(p_tx));

  // (5) NACK TAKEN AND REPLAY STARTED
  // The layer 1 signals that the bind does not pass are read by upward reference.
  wire nack_held = ysl_retry.hold_port && ysl_retry.fb_in_nack_reg;
  logic [3:0] nack_age;

  always_ff @(posedge clk) begin
    if (link_clear || nack_held || !ysl_retry.pend_nack_reg || ysl_retry.take_pend_nack) begin
      nack_age <= '0;
    end else if (nack_age != 4'd15) begin
      nack_age <= nack_age + 4'd1;
    end
  end

  a_formal_nack_wait :
  assert property (@(posedge clk) disable iff (link_clear) nack_age < 4'd5);

  a_formal_nack_requests :
  assert property (@(posedge clk) disable iff (link_clear)
                   ysl_retry.take_valid && ysl_retry.take_nack |=> link_clear || rp_req);

  // The first group follows rp_start within 8 cycles, plus 4 for every move of acked in
  // the wait, unless the replay ends or a NACK restarts it.
  logic [7:0] first_wait;
  logic [7:0] first_limit;
  logic first_due;

  always_ff @(posedge clk) begin
    if (link_clear) begin
      first_due <= 1'b0;
    end else if (rp_start) begin
      first_due   <= 1'b1;
      first_wait  <= '0;
      first_limit <= 8'd8;
    end else if (!rp_active || rp_valid || rp_req) begin
      first_due <= 1'b0;
    end else if (first_due) begin
      if (first_wait != 8'd255) first_wait <= first_wait + 8'd1;
      if (acked != acked_prev && first_limit < 8'd250) first_limit <= first_limit + 8'd4;
    end
  end

  a_formal_replay_first :
  assert property (@(posedge clk) disable iff (link_clear) first_due |-> first_wait < first_limit);

  // (5) PROGRESS
  logic [11:0] cycles;
  logic [11:0] bound;
  logic ready_all;

  always_ff @(posedge clk) begin
    if (link_clear) begin
      cycles <= '0;
      ready_all <= 1'b0;
    end else if (rp_start) begin
      cycles <= '0;
      ready_all <= 1'b1;
      bound <= 12'd8 + 12'(rep_out) * 12'd2 + 12'(port_data_used[10:2]) + 12'(|port_data_used[1:0]);
    end else if (rp_active) begin
      cycles <= cycles + 12'd1;
      ready_all <= ready_all && rp_ready;
    end
  end

  a_formal_replay_bounded :
  assert property (@(posedge clk) disable iff (link_clear)
                   rp_active && ready_all |-> cycles <= bound);

endmodule

bind ysl_retry ysl_retry_formal_sva u_retry_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n && rst_copy_n[0]),
    .link_reset  (link_reset || link_copy[0]),
    .st_wr_en    (st_wr_en),
    .st_wr_entry (st_wr_entry),
    .st_bc_wr    (st_bc_wr),
    .st_fct_wr   (st_fct_wr),
    .item_valid  (item_valid),
    .item_kind   (item_kind),
    .item_seq    (item_seq),
    .st_pend_items(st_pend_items),
    .st_pend_data(st_pend_data),
    .st_room_data(st_room_data),
    .st_room_bc  (st_room_bc),
    .st_room_fct (st_room_fct),
    .p_tx        (p_tx),
    .fb_valid    (fb_valid),
    .fb_pol      (fb_pol),
    .fb_seq      (fb_seq),
    .rp_req      (rp_req),
    .rp_start    (rp_start),
    .rp_active   (rp_active),
    .rp_valid    (rp_valid),
    .rp_data     (rp_data),
    .rp_num      (rp_num),
    .rp_ready    (rp_ready),
    .outstanding (outstanding),
    .acked       (acked_seq_reg),
    .last_rep    (last_rep_reg),
    .free_busy   (free_cmd_reg),
    .take_fb     (take_fb),
    .take_pol    (take_pol),
    .data_wr     (data_wr_reg),
    .data_free   (data_free_reg),
    .bc_wr       (bc_wr_reg),
    .bc_free     (bc_free_reg),
    .fct_wr      (fct_wr_reg),
    .fct_free    (fct_free_reg)
);
