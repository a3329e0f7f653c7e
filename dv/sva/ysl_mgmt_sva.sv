// Checker for ysl_mgmt, bound from bind_mgmt.sv.
module ysl_mgmt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        link_reset,
    input logic        link_fresh,
    input logic        cause
);

  localparam int RESET_CYCLES = 16;

  // APB HANDSHAKE
  logic        setup_reg;  // last cycle was a setup phase
  logic        open_reg;  // a transfer is open and has not completed
  logic [11:0] paddr_reg;
  logic        pwrite_reg;
  logic [31:0] pwdata_reg;
  logic [ 3:0] pstrb_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_reg <= 1'b0;
      open_reg  <= 1'b0;
    end else begin
      setup_reg <= s_apb_psel && !s_apb_penable;
      open_reg  <= s_apb_psel && !(s_apb_penable && s_apb_pready);
    end
    paddr_reg  <= s_apb_paddr;
    pwrite_reg <= s_apb_pwrite;
    pwdata_reg <= s_apb_pwdata;
    pstrb_reg  <= s_apb_pstrb;
  end

  pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_pready |-> s_apb_psel && s_apb_penable);

  pslverr_only_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  one_wait_state_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_reg && s_apb_psel && s_apb_penable |-> !s_apb_pready);

  one_wait_state_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_reg |=> !s_apb_psel || !s_apb_penable || s_apb_pready);

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup_reg |-> s_apb_psel && s_apb_penable);

  request_stable_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_reg |-> s_apb_psel && s_apb_paddr == paddr_reg && s_apb_pwrite == pwrite_reg &&
        s_apb_pstrb == pstrb_reg && (!s_apb_pwrite || s_apb_pwdata == pwdata_reg));

  no_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  // LINK RESET
  int   high_count;
  logic link_reset_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_count     <= 0;
      link_reset_reg <= 1'b0;
    end else begin
      high_count     <= link_reset ? high_count + 1 : 0;
      link_reset_reg <= link_reset;
    end
  end

  reset_not_longer :
  assert property (@(posedge clk) disable iff (!rst_n) link_reset |-> high_count < RESET_CYCLES);

  reset_not_shorter :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_reset_reg && !link_reset |-> high_count == RESET_CYCLES);

  cause_starts_reset :
  assert property (@(posedge clk) disable iff (!rst_n) cause && !link_reset |=> link_reset);

  reset_only_from_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !link_reset && !cause |=> !link_reset);

  fresh_through_reset :
  assert property (@(posedge clk) disable iff (!rst_n) link_reset |-> link_fresh);

endmodule
