// Random traffic on one ysl_ram_1p against a reference array.
module tb_ram_1p_check #(
    parameter DEPTH = 16,
    parameter WIDTH = 36,
    parameter SEED  = 1
) (
    input  wire        clk,
    input  wire        run,
    output reg  [31:0] errors,
    output reg  [31:0] reads
);

  localparam ADDR_W = $clog2(DEPTH);

  reg               en = 1'b0;
  reg               we = 1'b0;
  reg  [ADDR_W-1:0] addr = 0;
  reg  [ WIDTH-1:0] wdata = 0;
  reg  [ WIDTH-1:0] wmask = 0;
  wire [ WIDTH-1:0] rdata;

  ysl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .test_en(1'b0),
      .en     (en),
      .we     (we),
      .addr   (addr),
      .wdata  (wdata),
      .wmask  (wmask),
      .rdata  (rdata)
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
    if (en && !we) begin
      expected       <= model[addr];
      expected_known <= 1'b1;
      reads          <= reads + 1;
    end
    if (en && we) model[addr] <= (model[addr] & ~wmask) | (wdata & wmask);
  end

  always @(negedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors <= errors + 1;
      if (errors < 5)
        $display("  ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end

    random_bits = {$random(seed), $random(seed)};
    if (!run) begin
      en <= 1'b0;
    end else if (filled < DEPTH) begin
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= filled;
      wdata <= {$random(seed), $random(seed)};
      wmask <= {WIDTH{1'b1}};
      filled = filled + 1;
    end else begin
      en    <= random_bits[0] | random_bits[1];
      we    <= random_bits[2];
      addr  <= random_bits[ADDR_W+7:8];
      wdata <= {$random(seed), $random(seed)};
      wmask <= {$random(seed), $random(seed)};
    end
  end

endmodule
