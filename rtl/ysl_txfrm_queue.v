// Word queue between the frame source and the beat packer.
`include "ysl_defs.vh"
module ysl_txfrm_queue #(
    parameter ENTRY_W = 41,
    parameter DEPTH   = 32,
    parameter PUSH_N  = 6,
    parameter HEAD_N  = 4,
    parameter CLASS_W = 6
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                cg_test_en,
    input  wire                                clear,
    input  wire [                         2:0] push_num,
    input  wire [          PUSH_N*ENTRY_W-1:0] push_entry,
    input  wire [                         2:0] pop_num,
    output wire [                         5:0] count,
    output wire [HEAD_N*(ENTRY_W-CLASS_W)-1:0] head_entry,  // below the class bits
    output wire [          HEAD_N*CLASS_W-1:0] head_class
);

  localparam PTR_W = 5;
  localparam BANK_ENTRIES = 8;
  localparam BANKS = DEPTH / BANK_ENTRIES;
  localparam WINDOW = 2 * HEAD_N;

  // POINTERS
  // The count and the head indices are kept in registers, so no subtract or add sits
  // in front of the packer.
  reg     [PTR_W-1:0] wr_ptr_reg;
  reg     [PTR_W-1:0] head_index_reg                                [0:WINDOW-1];
  reg     [      5:0] count_reg;

  // The pop count arrives late in the cycle, so every outcome is formed first and the
  // pop count only selects.
  wire    [      5:0] count_pushed = count_reg + {3'b000, push_num};
  reg     [      5:0] count_next;
  reg     [PTR_W-1:0] head_next                                     [0:WINDOW-1];
  integer             head_slot;

  always @* begin
    case (pop_num)
      3'd1:    count_next = count_pushed - 6'd1;
      3'd2:    count_next = count_pushed - 6'd2;
      3'd3:    count_next = count_pushed - 6'd3;
      3'd4:    count_next = count_pushed - 6'd4;
      default: count_next = count_pushed;
    endcase
    for (head_slot = 0; head_slot < WINDOW; head_slot = head_slot + 1) begin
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
      for (head_slot = 0; head_slot < WINDOW; head_slot = head_slot + 1) begin
        head_index_reg[head_slot] <= head_slot[PTR_W-1:0];
      end
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {2'b00, push_num};
      count_reg  <= count_next;
      for (head_slot = 0; head_slot < WINDOW; head_slot = head_slot + 1) begin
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

  // Each head index selects a 32:1 mux of 35 bits, so the mux reads its own copies of
  // the index, each serving a few bits.
  localparam HEAD_W = ENTRY_W - CLASS_W;
  localparam INDEX_COPIES = 8;

  genvar copy;
  genvar column;

  generate
    for (head = 0; head < HEAD_N; head = head + 1) begin : g_head
      wire [PTR_W-1:0] index_copy[0:INDEX_COPIES-1];

      for (copy = 0; copy < INDEX_COPIES; copy = copy + 1) begin : g_copy
        reg [PTR_W-1:0] index_reg;

        (* keep *) always @(posedge clk) begin
          if (!rst_n || clear) begin
            index_reg <= head[PTR_W-1:0];
          end else begin
            index_reg <= head_next[head];
          end
        end

        assign index_copy[copy] = index_reg;
      end

      for (column = 0; column < HEAD_W; column = column + 1) begin : g_column
        assign head_entry[head*HEAD_W+column] =
            entry_value[index_copy[column*INDEX_COPIES/HEAD_W]][column];
      end
    end
  endgenerate

  // HEAD CLASS
  // The packer decides from these copies of the class bits of the four heads, so the
  // 32:1 entry mux only feeds its beat register. The copies are loaded from the window
  // of eight entries after this cycle's push, and the late pop count only selects.
  reg     [CLASS_W-1:0] class_reg    [0:HEAD_N-1];
  reg     [CLASS_W-1:0] window_class [0:WINDOW-1];
  reg     [CLASS_W-1:0] class_next   [0:HEAD_N-1];
  reg     [CLASS_W-1:0] stored_class;
  reg     [        2:0] push_slot;
  integer               position;
  integer               push_index;
  integer               class_slot;

  always @* begin
    for (position = 0; position < WINDOW; position = position + 1) begin
      if (position < HEAD_N) begin
        stored_class = class_reg[position];
      end else begin
        stored_class = entry_value[head_index_reg[position]][ENTRY_W-1-:CLASS_W];
      end
      push_slot = position[2:0] - count_reg[2:0];
      window_class[position] = push_entry[ENTRY_W-1-:CLASS_W];
      for (push_index = 1; push_index < PUSH_N; push_index = push_index + 1) begin
        if (push_slot == push_index[2:0]) begin
          window_class[position] = push_entry[push_index*ENTRY_W+ENTRY_W-1-:CLASS_W];
        end
      end
      if (count_reg > position[5:0]) begin
        window_class[position] = stored_class;
      end
    end

    for (position = 0; position < HEAD_N; position = position + 1) begin
      case (pop_num)
        3'd1:    class_next[position] = window_class[position+1];
        3'd2:    class_next[position] = window_class[position+2];
        3'd3:    class_next[position] = window_class[position+3];
        3'd4:    class_next[position] = window_class[position+4];
        default: class_next[position] = window_class[position];
      endcase
    end
  end

  always @(posedge clk) begin
    for (class_slot = 0; class_slot < HEAD_N; class_slot = class_slot + 1) begin
      if (!rst_n || clear) begin
        class_reg[class_slot] <= {CLASS_W{1'b0}};
      end else begin
        class_reg[class_slot] <= class_next[class_slot];
      end
    end
  end

  generate
    for (head = 0; head < HEAD_N; head = head + 1) begin : g_class
      assign head_class[head*CLASS_W+:CLASS_W] = class_reg[head];
    end
  endgenerate

endmodule
