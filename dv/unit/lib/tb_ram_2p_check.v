// Random traffic on one ysl_ram_2p against a reference array.
module tb_ram_2p_check #(
    parameter DEPTH = 64,
    parameter WIDTH = 36,
    parameter SEED  = 1
) (
    input  wire        clk,
    input  wire        run,
    output reg  [31:0] errors,
    output reg  [31:0] reads
);

  localparam ADDR_W = $clog2(DEPTH);

  reg               wr_en = 1'b0;
  reg  [ADDR_W-1:0] wr_addr = 0;
  reg  [ WIDTH-1:0] wr_data = 0;
  reg               rd_en = 1'b0;
  reg               rd_we = 1'b0;
  reg  [ADDR_W-1:0] rd_addr = 0;
  reg  [ WIDTH-1:0] rd_wdata = 0;
  wire [ WIDTH-1:0] rd_data;

  ysl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk     (clk),
      .test_en (1'b0),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_we   (rd_we),
      .rd_addr (rd_addr),
      .rd_wdata(rd_wdata),
      .rd_data (rd_data)
  );

  // REFERENCE
  reg     [WIDTH-1:0] model                 [0:DEPTH-1];
  reg     [WIDTH-1:0] expected;
  reg                 expected_known = 1'b0;
  reg     [     63:0] random_bits;
  integer             seed = SEED;
  integer             filled = 0;

  initial begin
    errors = 0;
    reads  = 0;
  end

  always @(posedge clk) begin
    if (rd_en && !rd_we) begin
      expected       <= model[rd_addr];
      expected_known <= 1'b1;
      reads          <= reads + 1;
    end
    if (rd_en && rd_we) model[rd_addr] <= rd_wdata;
    if (wr_en) model[wr_addr] <= wr_data;
  end

  // Inputs change at the falling edge, and the output is checked there too.
  always @(negedge clk) begin
    if (expected_known && rd_data !== expected) begin
      errors <= errors + 1;
      if (errors < 5)
        $display("  ram_2p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
    end

    random_bits = {$random(seed), $random(seed)};
    if (!run) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end else if (filled < DEPTH) begin
      wr_en   <= 1'b1;
      wr_addr <= filled;
      wr_data <= {$random(seed), $random(seed)};
      rd_en   <= 1'b0;
      filled = filled + 1;
    end else begin
      wr_en    <= random_bits[0];
      wr_addr  <= random_bits[ADDR_W+7:8];
      wr_data  <= {$random(seed), $random(seed)};
      rd_en    <= random_bits[1] | random_bits[2];
      rd_we    <= random_bits[5:3] == 3'd0;
      rd_addr  <= random_bits[ADDR_W+31:32];
      rd_wdata <= {$random(seed), $random(seed)};

      // A read of the row being written in the same cycle is undefined.
      if (random_bits[ADDR_W+7:8] == random_bits[ADDR_W+31:32]) wr_en <= 1'b0;
    end
  end

endmodule
