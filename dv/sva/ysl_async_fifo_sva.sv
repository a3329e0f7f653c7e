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

  localparam logic [ADDR_W:0] DEPTH_COUNT = 1 << ADDR_W;

  // The true fill level reads both domains at once. It only holds while
  // neither side has a flush flag up, because a flushing side zeroes its
  // pointer before the other side has seen the flag.
  logic            both_idle;
  logic [ADDR_W:0] occupancy;

  assign both_idle = wr_rst_n && rd_rst_n && (wr_link_reg == '0) && (rd_link_reg == '0);
  assign occupancy = wr_bin_reg - rd_bin_reg;

  // NOTHING ACCEPTED IN RESET
  wr_ready_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready);

  rd_valid_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_valid);

  // FULL AND EMPTY
  write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push && both_idle |-> occupancy < DEPTH_COUNT);

  read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop && both_idle |-> occupancy != '0);

  push_only_when_idle :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push |-> wr_link_reg == '0);

  pop_only_when_idle :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> rd_link_reg == '0);

  rd_data_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid |-> !$isunknown(rd_data));

  // GRAY POINTERS
  // A pointer moves one Gray step, or drops to zero in a flush.
  wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_gray_reg != $past(
      wr_gray_reg
  ) |-> $onehot(
      wr_gray_reg ^ $past(wr_gray_reg)
  ) || wr_gray_reg == '0);

  rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_gray_reg != $past(
      rd_gray_reg
  ) |-> $onehot(
      rd_gray_reg ^ $past(rd_gray_reg)
  ) || rd_gray_reg == '0);

  wr_gray_matches :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_gray_reg == (wr_bin_reg ^ (wr_bin_reg >> 1)));

  rd_gray_matches :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_gray_reg == (rd_bin_reg ^ (rd_bin_reg >> 1)));

  // FLUSH HANDSHAKE
  wr_zero_in_flush :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_link_reg != '0 |-> wr_bin_reg == '0);

  rd_zero_in_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_link_reg != '0 |-> rd_bin_reg == '0);

  // A request stays up until the acknowledge is back, so a side that has
  // just left reset still has it.
  wr_request_after_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $rose(wr_rst_n) |-> wr_link_reg[1]);

  rd_request_after_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $rose(rd_rst_n) |-> rd_link_reg[1]);

endmodule
