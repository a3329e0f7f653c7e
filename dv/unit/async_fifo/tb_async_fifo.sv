// Testbench of ysl_async_fifo with two unrelated clocks.
`timescale 1ns / 1ps
`include "dv/unit/async_fifo/tb_async_fifo_epoch.sv"

module tb_async_fifo;

  localparam int WIDTH = 32;
  localparam int ADDR_W = 3;
  localparam int DEPTH = 1 << ADDR_W;
  localparam int WATCHDOG = 20000;  // cycles of the slower clock without progress
  localparam int SEEN_RESET = 6;  // own cycles after which the other side's reset must show

  // CLOCKS
  realtime wr_half = 5.0;
  realtime rd_half = 6.83;
  logic    wr_clk = 0;
  logic    rd_clk = 0;

  always #(wr_half) wr_clk = ~wr_clk;
  always #(rd_half) rd_clk = ~rd_clk;

  // DUT
  logic             wr_rst_n = 0;
  logic             wr_en = 0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             wr_ready;
  logic [ ADDR_W:0] wr_level;
  logic             rd_rst_n = 0;
  logic             rd_en = 0;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [ ADDR_W:0] rd_level;

  ysl_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .test_en (1'b0),
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_data),
      .wr_ready(wr_ready),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en   (rd_en),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .rd_level(rd_level)
  );

  // EPOCH TESTBENCH
  // It runs beside this one with its own FIFO and clocks.
  logic   epoch_done;
  integer epoch_failed;

  tb_async_fifo_epoch u_epoch (
      .done        (epoch_done),
      .failed_tests(epoch_failed)
  );

  // SCOREBOARD
  // A word pushed before a reset of either side, or before the write side
  // has closed for the flush it causes, may be lost. Every word pushed once
  // the write side has opened again must arrive once and in order, even if
  // the read side is still flushing. A close seen within SEEN_RESET cycles
  // of the reset can belong to an earlier flush, so it does not count.
  typedef struct {
    int unsigned index;
    bit          may_drop;
  } entry_t;

  entry_t      expected          [$];
  int unsigned next_index = 0;
  int unsigned pushed = 0;
  int unsigned popped = 0;
  int unsigned dropped = 0;
  int          errors = 0;
  bit          flushing = 0;
  bit          seen_down = 0;
  int          mark_age = 0;
  int          passed = 0;
  int          failed = 0;

  // stimulus controls
  int          push_percent = 60;
  int          pop_percent = 60;
  bit          force_push = 0;
  bit          force_pop = 0;

  function automatic logic [WIDTH-1:0] word_of(int unsigned index);
    return {index[15:0] ^ 16'hA5C3, index[15:0]};
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("  error at %0t: %s", $realtime, message);
  endtask

  function automatic void mark_all();
    foreach (expected[i]) expected[i].may_drop = 1;
    flushing  = 1;
    seen_down = 0;
    mark_age  = 0;
  endfunction

  // WRITE SIDE
  int wr_cycles_in_rd_reset = 0;

  always @(posedge wr_clk) begin
    if (!wr_rst_n && wr_ready) fail("wr_ready high in write reset");
    if (wr_cycles_in_rd_reset > SEEN_RESET && wr_ready) fail("wr_ready high in read reset");
    wr_cycles_in_rd_reset <= rd_rst_n ? 0 : wr_cycles_in_rd_reset + 1;

    // Write side open again after a reset: nothing from before may follow.
    mark_age++;
    if (flushing) begin
      if (!u_dut.wr_open && mark_age > SEEN_RESET) begin
        seen_down = 1;
      end else if (seen_down) begin
        while (expected.size() > 0 && expected[0].may_drop) begin
          void'(expected.pop_front());
          dropped++;
        end
        foreach (expected[i]) if (expected[i].may_drop) fail("flushed word behind a kept one");
        flushing = 0;
      end
    end

    if (wr_en && wr_ready) begin
      if (wr_data != word_of(next_index)) fail("testbench pushed a wrong word");
      expected.push_back('{next_index, flushing});
      next_index++;
      pushed++;
    end
    if (wr_ready && int'(wr_level) > DEPTH - 1) fail("wr_ready high at full level");

    wr_en <= force_push || ($urandom_range(99) < push_percent);
  end

  // The offered word follows next_index, which moves at the rising edge.
  always @(negedge wr_clk) wr_data <= word_of(next_index);

  // WATCHDOG
  int unsigned last_moves = 0;
  int stall = 0;

  always @(posedge rd_clk) begin
    if (pushed + popped != last_moves) begin
      last_moves <= pushed + popped;
      stall <= 0;
    end else begin
      stall <= stall + 1;
    end
    if (stall > WATCHDOG) begin
      $display("FAIL cycle watchdog, no transfer for %0d read cycles", WATCHDOG);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "async FIFO testbench stalled");
    end
  end

  // READ SIDE
  int rd_cycles_in_wr_reset = 0;

  always @(posedge rd_clk) begin
    if (!rd_rst_n && rd_valid) fail("rd_valid high in read reset");
    if (rd_cycles_in_wr_reset > SEEN_RESET && rd_valid) fail("rd_valid high in write reset");
    rd_cycles_in_wr_reset <= wr_rst_n ? 0 : rd_cycles_in_wr_reset + 1;

    if (rd_valid && rd_level == 0) fail("rd_valid with zero level");
    if (rd_en && rd_valid) begin
      automatic int unsigned index = 32'(rd_data[15:0]);
      automatic bit found = 0;
      if (rd_data[31:16] != (rd_data[15:0] ^ 16'hA5C3)) fail("corrupted word");
      while (expected.size() > 0 && !found) begin
        if (expected[0].index[15:0] == index[15:0]) begin
          found = 1;
        end else if (expected[0].may_drop) begin
          void'(expected.pop_front());
          dropped++;
        end else begin
          fail($sformatf("word %0d lost, got %0d", expected[0].index, index));
          void'(expected.pop_front());
        end
      end
      if (!found) fail($sformatf("unexpected word %0d", index));
      else void'(expected.pop_front());
      popped++;
    end

    rd_en <= force_pop || ($urandom_range(99) < pop_percent);
  end

  // HELPERS
  task automatic wr_cycles(int count);
    repeat (count) @(posedge wr_clk);
  endtask

  task automatic rd_cycles(int count);
    repeat (count) @(posedge rd_clk);
  endtask

  task automatic reset_both();
    wr_rst_n <= 0;
    rd_rst_n <= 0;
    wr_cycles(10);
    rd_cycles(10);
    mark_all();
    wr_rst_n <= 1;
    rd_rst_n <= 1;
  endtask

  // Stop pushing and wait until every kept word has arrived.
  task automatic drain(int pop_rate = 100);
    int unsigned last_popped;
    int idle;
    push_percent = 0;
    pop_percent = pop_rate;
    idle = 0;
    while (idle < WATCHDOG) begin
      last_popped = popped;
      rd_cycles(1);
      if (popped != last_popped) idle = 0;
      else idle++;
      if (!flushing && expected.size() == 0) break;
    end
    if (expected.size() != 0) fail($sformatf("watchdog, %0d words stuck", expected.size()));
  endtask

  task automatic report(string name, int errors_before, int unsigned popped_before,
                        int unsigned need);
    if (errors == errors_before && popped - popped_before >= need) begin
      $display("PASS %s (%0d words, %0d flushed so far)", name, popped - popped_before, dropped);
    end else begin
      if (popped - popped_before < need) errors++;
      $display("FAIL %s (%0d words, %0d errors)", name, popped - popped_before,
               errors - errors_before);
    end
  endtask

  // TESTS
  task automatic finish_test(string name, int errors_before, int unsigned popped_before,
                             int unsigned need);
    report(name, errors_before, popped_before, need);
    if (errors == errors_before) passed++;
    else failed++;
  endtask

  task automatic random_traffic(string name, realtime wr_period, realtime rd_period, int push_rate,
                                int pop_rate, int cycles);
    int errors_before = errors;
    int unsigned popped_before = popped;
    wr_half = wr_period / 2;
    rd_half = rd_period / 2;
    push_percent = push_rate;
    pop_percent = pop_rate;
    wr_cycles(cycles);
    drain();
    finish_test(name, errors_before, popped_before, cycles / 20);
  endtask

  task automatic fill_and_empty();
    int errors_before = errors;
    int unsigned popped_before = popped;
    push_percent = 100;
    pop_percent  = 0;
    wr_cycles(60);
    rd_cycles(20);
    if (wr_ready || int'(wr_level) != DEPTH) fail($sformatf("not full, level %0d", wr_level));
    if (int'(rd_level) != DEPTH) fail($sformatf("read level %0d when full", rd_level));
    push_percent = 0;
    drain();
    rd_cycles(20);
    if (rd_valid || rd_level != 0) fail("not empty after drain");
    wr_cycles(20);
    if (wr_level != 0) fail($sformatf("write level %0d when empty", wr_level));
    finish_test("fill_and_empty", errors_before, popped_before, DEPTH);
  endtask

  // Reset one side in mid-traffic, then offer a transfer on that side in
  // the first cycle after the reset ends.
  task automatic reset_write_side(string name, int rounds);
    int errors_before = errors;
    int unsigned popped_before = popped;
    push_percent = 70;
    pop_percent  = 50;
    repeat (rounds) begin
      wr_cycles($urandom_range(40, 5));
      @(posedge wr_clk);
      wr_rst_n <= 0;
      mark_all();
      wr_cycles($urandom_range(30, 8));
      wr_rst_n   <= 1;
      force_push <= 1;
      @(posedge wr_clk);
      if (wr_ready) fail("write side accepts before the handshake");
      wait (wr_en && wr_ready);
      @(posedge wr_clk);
      force_push <= 0;
    end
    drain();
    finish_test(name, errors_before, popped_before, rounds);
  endtask

  task automatic reset_read_side(string name, int rounds);
    int errors_before = errors;
    int unsigned popped_before = popped;
    push_percent = 70;
    pop_percent  = 50;
    repeat (rounds) begin
      rd_cycles($urandom_range(40, 5));
      @(posedge rd_clk);
      rd_rst_n <= 0;
      mark_all();
      rd_cycles($urandom_range(30, 8));
      rd_rst_n  <= 1;
      force_pop <= 1;
      @(posedge rd_clk);
      if (rd_valid) fail("read side offers data before the handshake");
      wait (rd_en && rd_valid);
      @(posedge rd_clk);
      force_pop <= 0;
    end
    drain();
    finish_test(name, errors_before, popped_before, rounds);
  endtask

  // Overlapping resets of both sides, each released at a random time.
  task automatic reset_overlap(int rounds);
    int errors_before = errors;
    int unsigned popped_before = popped;
    push_percent = 70;
    pop_percent  = 70;
    repeat (rounds) begin
      wr_cycles($urandom_range(40, 5));
      fork
        begin
          @(posedge wr_clk);
          wr_rst_n <= 0;
          mark_all();
          wr_cycles($urandom_range(30, 8));
          wr_rst_n <= 1;
        end
        begin
          rd_cycles($urandom_range(10, 0));
          @(posedge rd_clk);
          rd_rst_n <= 0;
          mark_all();
          rd_cycles($urandom_range(30, 8));
          rd_rst_n <= 1;
        end
      join
    end
    drain();
    finish_test("reset_overlap", errors_before, popped_before, rounds);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_both();

    random_traffic("traffic_write_faster", 10.0, 13.66, 60, 90, 4000);
    random_traffic("traffic_read_faster", 13.66, 10.0, 90, 60, 4000);
    random_traffic("traffic_write_4x", 3.1, 12.7, 50, 100, 4000);
    random_traffic("traffic_read_4x", 12.7, 3.1, 100, 30, 4000);
    wr_half = 5.0;
    rd_half = 6.83;
    fill_and_empty();
    reset_write_side("reset_write_side", 25);
    reset_read_side("reset_read_side", 25);
    wr_half = 1.6;
    reset_read_side("reset_read_side_fast_write", 10);
    reset_write_side("reset_write_side_fast_write", 10);
    wr_half = 17.9;
    reset_read_side("reset_read_side_slow_write", 10);
    reset_write_side("reset_write_side_slow_write", 10);
    wr_half = 5.0;
    reset_overlap(20);
    random_traffic("traffic_after_resets", 10.0, 13.66, 60, 60, 2000);

    $display("%0d passed, %0d failed", passed, failed);
    wait (epoch_done);
    if (failed != 0 || epoch_failed != 0) $fatal(1, "async FIFO testbench failed");
    $finish;
  end

endmodule
