// Checker for ysl_async_fifo, bound from bind_lib.sv.
module ysl_async_fifo_sva #(
    parameter int WIDTH  = 36,
    parameter int ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             wr_push,
    input logic [      1:0] wr_link_reg,
    input logic [ ADDR_W:0] wr_bin_reg,
    input logic [ ADDR_W:0] wr_gray_reg,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_pop,
    input logic [      1:0] rd_link_reg,
    input logic [ ADDR_W:0] rd_bin_reg,
    input logic [ ADDR_W:0] rd_gray_reg,
    input logic [WIDTH-1:0] rd_data
);

  localparam logic [1:0] LINK_DOWN = 2'b00;
  localparam logic [1:0] LINK_FLUSHED = 2'b01;
  localparam logic [1:0] LINK_UP = 2'b11;
  localparam logic [ADDR_W:0] DEPTH_COUNT = 1 << ADDR_W;

  // The true fill level reads both domains at once. It is only meaningful
  // while both sides are up, because a side that drops zeroes its pointer.
  logic            both_up;
  logic [ADDR_W:0] occupancy;

  assign both_up   = (wr_link_reg == LINK_UP) && (rd_link_reg == LINK_UP);
  assign occupancy = wr_bin_reg - rd_bin_reg;

  // NOTHING ACCEPTED IN RESET
  wr_ready_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready);

  rd_valid_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid);

  // FULL AND EMPTY
  write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push && both_up |-> occupancy < DEPTH_COUNT);

  read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop && both_up |-> occupancy != '0);

  push_only_when_up :
  assert property (@(posedge wr_clk) wr_push |-> wr_link_reg == LINK_UP);

  pop_only_when_up :
  assert property (@(posedge rd_clk) rd_pop |-> rd_link_reg == LINK_UP);

  rd_data_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid |-> !$isunknown(rd_data));

  // GRAY POINTERS
  // A pointer moves one Gray step, or drops to zero as its side leaves UP.
  wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_gray_reg != $past(
      wr_gray_reg
  ) |-> $onehot(
      wr_gray_reg ^ $past(wr_gray_reg)
  ) || (wr_link_reg != LINK_UP && wr_gray_reg == '0));

  rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_gray_reg != $past(
      rd_gray_reg
  ) |-> $onehot(
      rd_gray_reg ^ $past(rd_gray_reg)
  ) || (rd_link_reg != LINK_UP && rd_gray_reg == '0));

  wr_gray_matches :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_gray_reg == (wr_bin_reg ^ (wr_bin_reg >> 1)));

  rd_gray_matches :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_gray_reg == (rd_bin_reg ^ (rd_bin_reg >> 1)));

  // LINK STATES
  wr_link_legal :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_link_reg inside {LINK_DOWN, LINK_FLUSHED, LINK_UP});

  rd_link_legal :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_link_reg inside {LINK_DOWN, LINK_FLUSHED, LINK_UP});

  wr_zero_unless_up :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_link_reg != LINK_UP |-> wr_bin_reg == '0);

  rd_zero_unless_up :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_link_reg != LINK_UP |-> rd_bin_reg == '0);

endmodule
