// Race check between clk and a gated clock derived from it.
`timescale 1ns / 1ps
module tb_gate_race;

  reg         clk = 1'b0;
  reg         rst_n = 1'b0;
  reg         enable_reg;
  wire        gclk;
  reg  [ 7:0] count_reg;  // clk domain
  reg  [ 7:0] capture_reg;  // gclk, launched on clk
  reg  [ 7:0] gated_count_reg;  // gclk
  reg  [ 7:0] back_reg;  // clk, launched on gclk
  reg  [31:0] random_word;

  always #5 clk = ~clk;

  ysl_clock_gate u_gate (
      .clk    (clk),
      .en     (enable_reg),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  // DESIGN UNDER CHECK
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= 8'd0;
      enable_reg <= 1'b1;
    end else begin
      count_reg <= count_reg + 8'd1;
      random_word = $random;
      enable_reg <= random_word[0];
    end
  end

  always @(posedge gclk) begin
    capture_reg     <= count_reg;
    gated_count_reg <= gated_count_reg + 8'd1;
  end

  always @(posedge clk) begin
    back_reg <= gated_count_reg;
  end

  // CHECK
  // Values are sampled at the falling edge, between two rising edges.
  reg     [7:0] last_count;
  reg     [7:0] last_capture;
  reg     [7:0] last_gated;
  reg           last_enable;
  reg           primed = 1'b0;
  integer       errors = 0;
  integer       gated_edges = 0;
  integer       cycle;

  always @(negedge clk) begin
    if (primed) begin
      if (capture_reg !== (last_enable ? last_count : last_capture)) errors = errors + 1;
      if (gated_count_reg !== (last_enable ? last_gated + 8'd1 : last_gated)) errors = errors + 1;
      if (back_reg !== last_gated) errors = errors + 1;
      if (last_enable) gated_edges = gated_edges + 1;
    end
    last_count   = count_reg;
    last_capture = capture_reg;
    last_gated   = gated_count_reg;
    last_enable  = enable_reg;
    primed       = rst_n;
  end

  initial begin
    capture_reg     = 8'd0;
    gated_count_reg = 8'd0;
    back_reg        = 8'd0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < 2000; cycle = cycle + 1) @(posedge clk);
    @(negedge clk);
    if (errors == 0 && gated_edges > 500 && gated_edges < 1500) begin
      $display("PASS gate_race (%0d gated edges)", gated_edges);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL gate_race (%0d errors, %0d gated edges)", errors, gated_edges);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

endmodule
