// Word queue between the frame source and the beat packer.
`include "ysl_defs.vh"
module ysl_txfrm_queue #(
    parameter ENTRY_W = 41,
    parameter DEPTH   = 32,
    parameter PUSH_N  = 6,
    parameter HEAD_N  = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cg_test_en,
    input  wire                      clear,
    input  wire [               2:0] push_num,
    input  wire [PUSH_N*ENTRY_W-1:0] push_entry,
    input  wire [               2:0] pop_num,
    output wire [               5:0] count,
    output wire [HEAD_N*ENTRY_W-1:0] head_entry
);

  localparam PTR_W = 5;
  localparam BANK_ENTRIES = 8;
  localparam BANKS = DEPTH / BANK_ENTRIES;

  // POINTERS
  // The count and the head indices are kept in registers, so no subtract or add sits
  // in front of the packer.
  reg     [PTR_W-1:0] wr_ptr_reg;
  reg     [PTR_W-1:0] head_index_reg                                [0:HEAD_N-1];
  reg     [      5:0] count_reg;

  // The pop count arrives late in the cycle, so every outcome is formed first and the
  // pop count only selects.
  wire    [      5:0] count_pushed = count_reg + {3'b000, push_num};
  reg     [      5:0] count_next;
  reg     [PTR_W-1:0] head_next                                     [0:HEAD_N-1];
  integer             head_slot;

  always @* begin
    case (pop_num)
      3'd1:    count_next = count_pushed - 6'd1;
      3'd2:    count_next = count_pushed - 6'd2;
      3'd3:    count_next = count_pushed - 6'd3;
      3'd4:    count_next = count_pushed - 6'd4;
      default: count_next = count_pushed;
    endcase
    for (head_slot = 0; head_slot < HEAD_N; head_slot = head_slot + 1) begin
      case (pop_num)
        3'd1:    head_next[head_slot] = head_index_reg[head_slot] + 5'd1;
        3'd2:    head_next[head_slot] = head_index_reg[head_slot] + 5'd2;
        3'd3:    head_next[head_slot] = head_index_reg[head_slot] + 5'd3;
        3'd4:    head_next[head_slot] = head_index_reg[head_slot] + 5'd4;
        default: head_next[head_slot] = head_index_reg[head_slot];
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= 6'd0;
      for (head_slot = 0; head_slot < HEAD_N; head_slot = head_slot + 1) begin
        head_index_reg[head_slot] <= head_slot[PTR_W-1:0];
      end
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {2'b00, push_num};
      count_reg  <= count_next;
      for (head_slot = 0; head_slot < HEAD_N; head_slot = head_slot + 1) begin
        head_index_reg[head_slot] <= head_next[head_slot];
      end
    end
  end

  assign count = count_reg;

  // ENTRY WRITE SELECT
  wire [ENTRY_W-1:0] entry_value [0:DEPTH-1];
  wire [  DEPTH-1:0] entry_write;
  wire [  BANKS-1:0] bank_write;
  wire [  BANKS-1:0] bank_clk;

  genvar entry;
  genvar bank;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [  PTR_W-1:0] offset = entry[PTR_W-1:0] - wr_ptr_reg;
      reg  [ENTRY_W-1:0] value_reg;
      reg  [ENTRY_W-1:0] value_next;

      assign entry_write[entry] = !clear && ({2'b00, offset} < {4'b0000, push_num});

      integer slot;
      always @* begin
        value_next = push_entry[0+:ENTRY_W];
        for (slot = 1; slot < PUSH_N; slot = slot + 1) begin
          if (offset == slot[PTR_W-1:0]) begin
            value_next = push_entry[slot*ENTRY_W+:ENTRY_W];
          end
        end
      end

      always @(posedge bank_clk[entry/BANK_ENTRIES]) begin
        if (entry_write[entry]) begin
          value_reg <= value_next;
        end
      end

      assign entry_value[entry] = value_reg;
    end

    // CLOCK GATES
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_write[bank] = |entry_write[bank*BANK_ENTRIES+:BANK_ENTRIES];

      ysl_clock_gate #(
          .FLOPS(BANK_ENTRIES * ENTRY_W)
      ) u_gate (
          .clk    (clk),
          .en     (bank_write[bank]),
          .test_en(cg_test_en),
          .gclk   (bank_clk[bank])
      );
    end
  endgenerate

  // HEAD WINDOW
  genvar head;

  generate
    for (head = 0; head < HEAD_N; head = head + 1) begin : g_head
      assign head_entry[head*ENTRY_W+:ENTRY_W] = entry_value[head_index_reg[head]];
    end
  endgenerate

endmodule
