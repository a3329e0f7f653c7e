// RAM wrappers at the sizes the units use, against reference arrays.
`timescale 1ns / 1ps
module tb_ram;

  localparam CYCLES = 6000;

  reg clk = 1'b0;
  reg run = 1'b0;

  always #5 clk = ~clk;

  wire [31:0] errors[0:5];
  wire [31:0] reads [0:5];

  tb_ram_2p_check #(
      .DEPTH(64),
      .WIDTH(36),
      .SEED (11)
  ) u_2p_64x36 (
      .clk   (clk),
      .run   (run),
      .errors(errors[0]),
      .reads (reads[0])
  );

  tb_ram_2p_check #(
      .DEPTH(256),
      .WIDTH(36),
      .SEED (12)
  ) u_2p_256x36 (
      .clk   (clk),
      .run   (run),
      .errors(errors[1]),
      .reads (reads[1])
  );

  tb_ram_2p_check #(
      .DEPTH(1024),
      .WIDTH(36),
      .SEED (13)
  ) u_2p_1024x36 (
      .clk   (clk),
      .run   (run),
      .errors(errors[2]),
      .reads (reads[2])
  );

  tb_ram_1p_check #(
      .DEPTH(16),
      .WIDTH(36),
      .SEED (14)
  ) u_1p_16x36 (
      .clk   (clk),
      .run   (run),
      .errors(errors[3]),
      .reads (reads[3])
  );

  tb_ram_1p_check #(
      .DEPTH(256),
      .WIDTH(36),
      .SEED (15)
  ) u_1p_256x36 (
      .clk   (clk),
      .run   (run),
      .errors(errors[4]),
      .reads (reads[4])
  );

  tb_ram_2p_check #(
      .DEPTH(512),
      .WIDTH(20),
      .SEED (16)
  ) u_2p_512x20 (
      .clk   (clk),
      .run   (run),
      .errors(errors[5]),
      .reads (reads[5])
  );

  integer index;
  reg [8*16-1:0] name;
  integer passed = 0;
  integer failed = 0;

  initial begin
    repeat (2) @(negedge clk);
    run = 1'b1;
    repeat (CYCLES) @(negedge clk);
    run = 1'b0;
    repeat (3) @(negedge clk);
    for (index = 0; index < 6; index = index + 1) begin
      case (index)
        0: name = "ram_2p_64x36";
        1: name = "ram_2p_256x36";
        2: name = "ram_2p_1024x36";
        3: name = "ram_1p_16x36";
        4: name = "ram_1p_256x36";
        default: name = "ram_2p_512x20";
      endcase
      if (errors[index] == 0 && reads[index] > CYCLES / 4) begin
        $display("PASS %0s (%0d reads)", name, reads[index]);
        passed = passed + 1;
      end else begin
        $display("FAIL %0s (%0d errors, %0d reads)", name, errors[index], reads[index]);
        failed = failed + 1;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
