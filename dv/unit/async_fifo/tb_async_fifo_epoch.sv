// Epoch-tagged testbench of ysl_async_fifo with resets under traffic.
`timescale 1ns / 1ps
module tb_async_fifo_epoch (
    output reg     done,
    output integer failed_tests
);

  localparam WIDTH = 36;
  localparam ADDR_W = 3;
  localparam DEPTH = 1 << ADDR_W;
  localparam SETTLE_CYCLES = 4;  // flag crossing plus margin

  // CLOCKS
  real wr_half = 5.2;
  real rd_half = 6.4;
  reg  wr_clk = 1'b0;
  reg  rd_clk = 1'b0;

  always #(wr_half) wr_clk = ~wr_clk;
  always #(rd_half) rd_clk = ~rd_clk;

  // DUT
  reg              wr_rst_n = 1'b0;
  reg              rd_rst_n = 1'b0;
  reg              wr_en = 1'b0;
  reg              rd_en = 1'b0;
  wire [WIDTH-1:0] wr_data;
  wire             wr_ready;
  wire [ ADDR_W:0] wr_level;
  wire             wr_active;
  wire             rd_valid;
  wire [WIDTH-1:0] rd_data;
  wire [ ADDR_W:0] rd_level;
  wire             rd_active;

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

  // A side is active while it is out of its flush
  assign wr_active = u_dut.wr_open;
  assign rd_active = u_dut.rd_open;

  // TEST CONTROL
  integer seed = 1;
  integer errors = 0;
  integer passed_tests = 0;
  integer wr_rate = 50;  // percent
  integer rd_rate = 50;
  reg     writing = 1'b0;
  reg     wr_hold_en = 1'b0;  // keep wr_en high, used around resets
  reg     rd_hold_en = 1'b0;

  // Word layout {epoch, sequence, check}
  function [11:0] check_bits;
    input [7:0] epoch;
    input [15:0] sequence_number;
    begin
      check_bits = {epoch[3:0], 8'h5A} ^ sequence_number[11:0] ^ {sequence_number[15:12], 8'h00}
          ^ {sequence_number[7:0], sequence_number[15:12]};
    end
  endfunction

  // WRITER
  reg     [ 7:0] wr_epoch = 8'd0;
  reg     [15:0] wr_seq = 16'd0;
  reg            wr_active_prev = 1'b0;
  integer        wr_random;
  integer        rd_reset_age = 0;
  integer        words_written = 0;

  assign wr_data = {wr_epoch, wr_seq, check_bits(wr_epoch, wr_seq)};

  always @(posedge wr_clk) begin
    wr_random = $random(seed);

    // Words not yet read when the write side leaves the active state are
    // dropped, so later words start a new epoch.
    if (wr_en && wr_ready) begin
      wr_seq <= wr_seq + 16'd1;
      words_written = words_written + 1;
    end
    wr_active_prev <= wr_active;
    if (wr_active_prev && !wr_active) begin
      wr_epoch <= wr_epoch + 8'd1;
      wr_seq   <= 16'd0;
    end

    if (wr_hold_en) wr_en <= 1'b1;
    else if (!writing) wr_en <= 1'b0;
    else if (!wr_en || wr_ready) wr_en <= ({wr_random} % 100) < wr_rate;

    // Reset rules on the write side
    if (!wr_rst_n && wr_ready) begin
      $display("ERROR %0t: write side ready while in reset", $time);
      errors = errors + 1;
    end
    rd_reset_age = rd_rst_n ? 0 : rd_reset_age + 1;
    if (rd_reset_age > SETTLE_CYCLES && wr_ready) begin
      $display("ERROR %0t: write side ready while the read side is in reset", $time);
      errors = errors + 1;
    end
    if (wr_ready && wr_level >= DEPTH) begin
      $display("ERROR %0t: write level %0d with room", $time, wr_level);
      errors = errors + 1;
    end
  end

  // READER
  reg [7:0]  rd_epoch = 8'd0;
  reg [15:0] rd_seq = 16'd0;
  reg [7:0]  got_epoch;
  reg [15:0] got_seq;
  reg [11:0] got_check;
  reg [7:0]  epoch_step;
  integer    rd_random;
  integer    wr_reset_age = 0;
  integer    words_read = 0;

  always @(posedge rd_clk) begin
    rd_random = $random(seed);

    if (rd_valid && rd_en) begin
      {got_epoch, got_seq, got_check} = rd_data;
      epoch_step = got_epoch - rd_epoch;
      words_read = words_read + 1;
      if (got_check !== check_bits(got_epoch, got_seq)) begin
        $display("ERROR %0t: corrupt word %h", $time, rd_data);
        errors = errors + 1;
      end else if (got_epoch == rd_epoch && got_seq == rd_seq) begin
        rd_seq <= rd_seq + 16'd1;
      end else if (epoch_step > 0 && epoch_step < 128 && got_seq == 16'd0) begin
        rd_epoch <= got_epoch;
        rd_seq   <= 16'd1;
      end else begin
        $display("ERROR %0t: got epoch %0d word %0d, expected epoch %0d word %0d", $time,
                 got_epoch, got_seq, rd_epoch, rd_seq);
        errors = errors + 1;
      end
    end

    if (rd_hold_en) rd_en <= 1'b1;
    else rd_en <= ({rd_random} % 100) < rd_rate;

    // Reset rules on the read side
    if (!rd_rst_n && rd_valid) begin
      $display("ERROR %0t: read side valid while in reset", $time);
      errors = errors + 1;
    end
    wr_reset_age = wr_rst_n ? 0 : wr_reset_age + 1;
    if (wr_reset_age > SETTLE_CYCLES && rd_valid) begin
      $display("ERROR %0t: read side valid while the write side is in reset", $time);
      errors = errors + 1;
    end
    if (rd_valid && rd_level == 0) begin
      $display("ERROR %0t: read level zero with a word valid", $time);
      errors = errors + 1;
    end
  end

  // STEPS
  task automatic wr_cycles(input integer count);
    repeat (count) @(posedge wr_clk);
  endtask

  task automatic rd_cycles(input integer count);
    repeat (count) @(posedge rd_clk);
  endtask

  task automatic pulse_wr_reset(input integer length);
    begin
      @(posedge wr_clk);
      wr_rst_n   <= 1'b0;
      wr_hold_en <= 1'b1;
      wr_cycles(length);
      wr_rst_n <= 1'b1;
      // Offer a word in the first cycle after the reset
      wr_cycles(3);
      wr_hold_en <= 1'b0;
    end
  endtask

  task automatic pulse_rd_reset(input integer length);
    begin
      @(posedge rd_clk);
      rd_rst_n   <= 1'b0;
      rd_hold_en <= 1'b1;
      rd_cycles(length);
      rd_rst_n <= 1'b1;
      rd_cycles(3);
      rd_hold_en <= 1'b0;
    end
  endtask

  task automatic expect_link(input integer limit);
    integer waited;
    begin
      waited = 0;
      while (!(wr_active && rd_active) && waited < limit) begin
        @(posedge wr_clk);
        waited = waited + 1;
      end
      if (!(wr_active && rd_active)) begin
        $display("ERROR %0t: sides not active %0d cycles after reset", $time, limit);
        errors = errors + 1;
      end
    end
  endtask

  // Stop writing, let the reader empty the FIFO and compare the last epoch
  task automatic drain_and_check;
    begin
      writing = 1'b0;
      rd_rate = 100;
      wr_cycles(4);
      rd_cycles(40);
      if (rd_valid || rd_level != 0 || wr_level != 0) begin
        $display("ERROR %0t: not empty after drain", $time);
        errors = errors + 1;
      end
      if (wr_seq != 0 && (rd_epoch != wr_epoch || rd_seq != wr_seq)) begin
        $display("ERROR %0t: last epoch %0d has %0d words written, %0d read (reader in epoch %0d)",
                 $time, wr_epoch, wr_seq, rd_seq, rd_epoch);
        errors = errors + 1;
      end
    end
  endtask

  task automatic finish_test(input [8*32-1:0] name, input integer errors_before);
    begin
      drain_and_check();
      if (errors == errors_before) begin
        $display("PASS epoch %0s", name);
        passed_tests = passed_tests + 1;
      end else begin
        $display("FAIL epoch %0s (%0d errors)", name, errors - errors_before);
        failed_tests = failed_tests + 1;
      end
    end
  endtask

  // TESTS
  task automatic test_traffic(input [8*32-1:0] name, input real wr_half_ns, input real rd_half_ns,
                              input integer write_rate, input integer read_rate);
    integer errors_before;
    integer written_before;
    integer read_before;
    begin
      errors_before = errors;
      written_before = words_written;
      read_before = words_read;
      wr_half = wr_half_ns;
      rd_half = rd_half_ns;
      wr_rate = write_rate;
      rd_rate = read_rate;
      writing = 1'b1;
      wr_cycles(3000);
      if (words_read - read_before < 200 || words_written - written_before < 200) begin
        $display("ERROR %0t: too little traffic", $time);
        errors = errors + 1;
      end
      finish_test(name, errors_before);
    end
  endtask

  task automatic test_resets(input [8*32-1:0] name, input integer which, input integer rounds,
                             input integer max_length);
    integer errors_before;
    integer round;
    integer length;
    integer offset;
    begin
      errors_before = errors;
      for (round = 0; round < rounds; round = round + 1) begin
        wr_half = 4.0 + ({$random(seed)} % 5000) / 1000.0;
        rd_half = 4.0 + ({$random(seed)} % 5000) / 1000.0;
        wr_rate = 30 + {$random(seed)} % 71;
        rd_rate = 30 + {$random(seed)} % 71;
        writing = 1'b1;
        wr_cycles(20 + {$random(seed)} % 40);
        length = 1 + {$random(seed)} % max_length;
        offset = {$random(seed)} % 6;
        case (which)
          0: pulse_wr_reset(length);
          1: pulse_rd_reset(length);
          default: begin
            fork
              pulse_wr_reset(length);
              begin
                wr_cycles(offset);
                pulse_rd_reset(1 + {$random(seed)} % max_length);
              end
            join
          end
        endcase
        expect_link(200);
        wr_cycles(30 + {$random(seed)} % 40);
        if (round % 4 == 3) drain_and_check();
      end
      finish_test(name, errors_before);
    end
  endtask

  // Resets that start again while the flush handshake is still running
  task automatic test_reset_storm(input [8*32-1:0] name);
    integer errors_before;
    integer round;
    begin
      errors_before = errors;
      writing = 1'b1;
      wr_rate = 80;
      rd_rate = 80;
      for (round = 0; round < 40; round = round + 1) begin
        fork
          begin
            wr_cycles({$random(seed)} % 8);
            pulse_wr_reset(1);
          end
          begin
            rd_cycles({$random(seed)} % 8);
            pulse_rd_reset(1);
          end
        join
        if (round % 3 == 0) wr_cycles({$random(seed)} % 12);
      end
      expect_link(200);
      wr_cycles(200);
      finish_test(name, errors_before);
    end
  endtask

  initial begin
    done = 1'b0;
    failed_tests = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wr_cycles(3);
    fork
      wr_rst_n <= 1'b1;
      rd_rst_n <= 1'b1;
    join
    expect_link(100);

    test_traffic("traffic_read_faster", 5.2, 3.7, 70, 60);
    test_traffic("traffic_write_faster", 3.1, 6.9, 60, 80);
    test_traffic("traffic_fill_and_empty", 4.3, 4.7, 95, 15);
    test_traffic("traffic_full_rate", 5.0, 5.1, 100, 100);
    test_resets("write_reset_alone", 0, 24, 10);
    test_resets("read_reset_alone", 1, 24, 10);
    test_resets("both_resets_overlapping", 2, 24, 10);
    test_resets("one_cycle_write_reset", 0, 12, 1);
    test_resets("one_cycle_read_reset", 1, 12, 1);
    test_reset_storm("reset_storm");

    $display("epoch testbench: %0d passed, %0d failed", passed_tests, failed_tests);
    done = 1'b1;
  end

  // Cycle watchdog
  initial begin
    #5ms;
    if (!done) begin
      $display("FAIL epoch testbench watchdog");
      $fatal(1, "async FIFO epoch testbench hung");
    end
  end

endmodule
