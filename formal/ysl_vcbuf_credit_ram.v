// Two-port RAM with free read data, for proofs that do not depend on the words.
module ysl_ram_2p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 36,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire test_en,

    // write port
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    // read port, writes rd_wdata instead when rd_we is set
    input  wire              rd_en,
    input  wire              rd_we,
    input  wire [ADDR_W-1:0] rd_addr,
    input  wire [ WIDTH-1:0] rd_wdata,
    output wire [ WIDTH-1:0] rd_data
);

  // The solver picks the read data in every cycle, so a proof over this
  // model holds for any contents the real array could return.
  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
