// Sixteen-message first-word-fall-through FIFO.
module ysl_vcbuf_msgfifo #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             port_rst_n,
    input  wire             cg_test_en,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             out_valid,
    output wire             out_valid_next,
    output wire [WIDTH-1:0] out_data,
    output wire [      4:0] count
);

  localparam DEPTH = 16;

  reg  [3:0] wr_ptr_reg;
  reg  [3:0] rd_ptr_reg;
  reg  [4:0] ram_count_reg;  // written rows not yet read into the head
  reg        head_valid_reg;

  // The read register of the RAM is the head. A row becomes readable the
  // cycle after its write.
  wire       head_pop = pop && head_valid_reg;
  wire       load = (ram_count_reg != 5'd0) && (!head_valid_reg || head_pop);

  wire       head_valid_next = load || (head_valid_reg && !head_pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= 4'd0;
      rd_ptr_reg    <= 4'd0;
      ram_count_reg <= 5'd0;
    end else begin
      wr_ptr_reg    <= wr_ptr_reg + {3'd0, push};
      rd_ptr_reg    <= rd_ptr_reg + {3'd0, load};
      ram_count_reg <= ram_count_reg + {4'd0, push} - {4'd0, load};
    end
  end

  // The head valid can drive a port, so it takes the port reset, which is
  // one cycle ahead of or the same as the other reset.
  always @(posedge clk) begin
    if (!port_rst_n) head_valid_reg <= 1'b0;
    else head_valid_reg <= head_valid_next;
  end

  // READ SLICES
  // The RAM is cut into four slices, each read through its own copy of the read
  // pointer, so no pointer bit drives the select of the whole 64-bit row mux.
  // The copies are kept apart because synthesis would merge identical flops.
  localparam SLICES = 4;
  localparam SLICE_W = WIDTH / SLICES;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      (* keep *) reg [3:0] rd_addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) rd_addr_reg <= 4'd0;
        else rd_addr_reg <= rd_ptr_reg + {3'd0, load};
      end

      ysl_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(SLICE_W)
      ) u_ram (
          .clk     (clk),
          .test_en (cg_test_en),
          .wr_en   (push),
          .wr_addr (wr_ptr_reg),
          .wr_data (push_data[slice*SLICE_W+:SLICE_W]),
          .rd_en   (load),
          .rd_we   (1'b0),
          .rd_addr (rd_addr_reg),
          .rd_wdata({SLICE_W{1'b0}}),
          .rd_data (out_data[slice*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  assign out_valid      = head_valid_reg;
  assign out_valid_next = head_valid_next;
  assign count          = ram_count_reg + {4'd0, head_valid_reg};

endmodule
