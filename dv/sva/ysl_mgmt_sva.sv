// Checker for ysl_mgmt, bound from bind_mgmt.sv.
module ysl_mgmt_sva #(
    parameter int RESET_COPIES = 1,
    parameter int LINK_COPIES  = 1,
    parameter int CONFIG_W     = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            11:0] s_apb_paddr,
    input logic                    s_apb_psel,
    input logic                    s_apb_penable,
    input logic                    s_apb_pwrite,
    input logic [            31:0] s_apb_pwdata,
    input logic [             3:0] s_apb_pstrb,
    input logic                    s_apb_pready,
    input logic                    s_apb_pslverr,
    input logic                    irq,
    input logic                    irq_pending,      // an enabled IRQ_STATUS bit is set
    input logic                    link_reset,
    input logic                    link_fresh,
    input logic                    cause,
    input logic [RESET_COPIES-1:0] rst_copy_n,
    input logic [ LINK_COPIES-1:0] link_reset_copy,
    input logic [    CONFIG_W-1:0] config_value      // every cfg_* output
);

  localparam int RESET_CYCLES = 16;

  default clocking cb @(posedge clk);
  endclocking

  // Flops start from random values, so nothing is checked until two cycles after rst_n was low
  logic rst_low_reg = 1'b0;
  logic rst_seen_reg = 1'b0;
  logic rst_n_past_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) rst_low_reg <= 1'b1;
    rst_seen_reg   <= rst_low_reg;
    rst_n_past_reg <= rst_n;
  end

  logic in_reset;
  assign in_reset = !rst_copy_n[0];

  // RESET COPIES
  copies_agree :
  assert property (rst_seen_reg |-> rst_copy_n == {RESET_COPIES{rst_copy_n[0]}})
  else $error("mgmt: reset copies disagree (%b)", rst_copy_n);

  copies_follow_rst_n :
  assert property (rst_seen_reg |-> rst_copy_n[0] == rst_n_past_reg)
  else $error("mgmt: reset copy is not rst_n one cycle later");

  link_copies_agree :
  assert property (rst_seen_reg && !in_reset |-> link_reset_copy == {LINK_COPIES{link_reset_copy[0]}})
  else $error("mgmt: link reset copies disagree (%b)", link_reset_copy);

  link_copies_follow :
  assert property (rst_seen_reg && !in_reset && !$past(
      in_reset
  ) |-> link_reset_copy[0] == $past(
      link_reset
  ))
  else $error("mgmt: link reset copy is not link_reset one cycle later");

  // PORT FLOPS
  ports_quiet_in_reset :
  assert property (rst_seen_reg && in_reset |-> !s_apb_pready && !s_apb_pslverr && !irq)
  else $error("mgmt: PREADY, PSLVERR or irq high while the unit is in reset");

  irq_follows_status :
  assert property (rst_seen_reg && !in_reset |-> irq == ($past(rst_n) && $past(irq_pending)))
  else $error("mgmt: irq is not the enabled status of the cycle before");

  // APB HANDSHAKE
  logic        setup_reg;  // last cycle was a setup phase
  logic        open_reg;  // a transfer is open and has not completed
  logic [ 1:0] wait_count;  // access cycles without PREADY, out of reset
  logic [11:0] paddr_reg;
  logic        pwrite_reg;
  logic [31:0] pwdata_reg;
  logic [ 3:0] pstrb_reg;

  always_ff @(posedge clk) begin
    setup_reg <= s_apb_psel && !s_apb_penable;
    if (!rst_n) begin
      open_reg   <= 1'b0;
      wait_count <= 2'd0;
    end else begin
      open_reg <= s_apb_psel && !(s_apb_penable && s_apb_pready);
      if (s_apb_psel && s_apb_penable && !s_apb_pready && wait_count != 2'd3)
        wait_count <= wait_count + 2'd1;
      else if (!(s_apb_psel && s_apb_penable)) wait_count <= 2'd0;
      else if (s_apb_pready) wait_count <= 2'd0;
    end
    paddr_reg  <= s_apb_paddr;
    pwrite_reg <= s_apb_pwrite;
    pwdata_reg <= s_apb_pwdata;
    pstrb_reg  <= s_apb_pstrb;
  end

  pready_only_in_access :
  assert property (disable iff (!rst_n || !rst_seen_reg) s_apb_pready |-> s_apb_psel && s_apb_penable);

  pslverr_only_with_pready :
  assert property (disable iff (!rst_n || !rst_seen_reg) s_apb_pslverr |-> s_apb_pready);

  one_wait_state_first :
  assert property (rst_seen_reg && setup_reg && s_apb_psel && s_apb_penable |-> !s_apb_pready)
  else $error("mgmt: PREADY in the first access cycle");

  // A setup taken in the last cycle of rst_n still completes after one wait state
  one_wait_state_second :
  assert property (rst_seen_reg && setup_reg && rst_n |=> s_apb_pready)
  else $error("mgmt: no PREADY in the second access cycle");

  // An access left open by a reset completes in the second cycle after rst_n rises
  held_access_completes :
  assert property (disable iff (!rst_n || !rst_seen_reg) s_apb_psel && s_apb_penable && !s_apb_pready |->
      wait_count < 2'd2)
  else $error("mgmt: an access waits more than two cycles out of reset");

  access_follows_setup :
  assert property (disable iff (!rst_n || !rst_seen_reg) setup_reg |-> s_apb_psel && s_apb_penable);

  // The master may drop a transfer when it sees the reset port, one cycle before rst_n
  // here falls, so a change is checked a cycle late and passes if rst_n is low by then.
  logic request_changed;
  assign request_changed = open_reg && !(s_apb_psel && s_apb_paddr == paddr_reg &&
      s_apb_pwrite == pwrite_reg && s_apb_pstrb == pstrb_reg &&
      (!s_apb_pwrite || s_apb_pwdata == pwdata_reg));

  request_stable_in_transfer :
  assert property (rst_seen_reg && $past(rst_n && request_changed) |-> !rst_n)
  else $error("mgmt: the request changed inside a transfer");

  // CONFIGURATION
  // A register changes only at the end of the cycle in which a write completes, or in reset
  config_changes_on_write :
  assert property (rst_seen_reg && $changed(
      config_value
  ) |-> $past(
      s_apb_pready && s_apb_pwrite
  ) || $past(
      in_reset
  ))
  else $error("mgmt: a cfg output changed without a completed write");

  // LINK RESET
  int   high_count;
  logic link_reset_reg;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      high_count     <= 0;
      link_reset_reg <= 1'b0;
    end else begin
      high_count     <= link_reset ? high_count + 1 : 0;
      link_reset_reg <= link_reset;
    end
  end

  reset_not_longer :
  assert property (disable iff (in_reset || !rst_seen_reg) link_reset |-> high_count < RESET_CYCLES);

  reset_not_shorter :
  assert property (disable iff (in_reset || !rst_seen_reg)
    link_reset_reg && !link_reset |-> high_count == RESET_CYCLES);

  cause_starts_reset :
  assert property (disable iff (in_reset || !rst_seen_reg) cause && !link_reset |=> link_reset);

  reset_only_from_cause :
  assert property (disable iff (in_reset || !rst_seen_reg) !link_reset && !cause |=> !link_reset);

  fresh_through_reset :
  assert property (disable iff (in_reset || !rst_seen_reg) link_reset |-> link_fresh);

endmodule
