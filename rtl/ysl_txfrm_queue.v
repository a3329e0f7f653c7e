// Word queue between the frame source and the beat packer.
`include "ysl_defs.vh"
module ysl_txfrm_queue #(
    parameter ENTRY_W    = 41,
    parameter PUSH_N     = 6,
    parameter BANK_DEPTH = 6
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cg_test_en,
    input  wire                      link_reset,
    input  wire                      clear,
    input  wire [               2:0] push_num,
    input  wire [PUSH_N*ENTRY_W-1:0] push_entry,
    input  wire [               3:0] take,        // head entries popped, head 0 first
    output wire [               5:0] count,
    output wire [     4*ENTRY_W-1:0] head_entry
);

  // Entries go to eight banks in turn, so the four head entries always sit in four banks.
  // Each bank keeps its oldest entry in a register, which the packer reads through one-hot
  // selects, so no select drives more than one entry width of mux inputs.
  localparam BANKS = 8;
  localparam HEAD_N = 4;
  localparam GROUPS = 5;
  localparam CLASS_W = 6;  // replay, kind and tag last at the top of an entry

  // RESET COPIES
  wire [GROUPS-1:0] rst_copy;
  wire [GROUPS-1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(GROUPS)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy)
  );

  ysl_reset_copy #(
      .COPIES(GROUPS)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire [GROUPS-1:0] empty_now = ~rst_copy | link_copy | {GROUPS{clear}};

  // ROTATION
  function automatic [BANKS-1:0] rotate_up;
    input [BANKS-1:0] value;
    input [2:0] amount;
    begin
      rotate_up = (value << amount) | (value >> (BANKS - amount));
    end
  endfunction

  function automatic [BANK_DEPTH-1:0] step_up;
    input [BANK_DEPTH-1:0] value;
    begin
      step_up = {value[BANK_DEPTH-2:0], value[BANK_DEPTH-1]};
    end
  endfunction

  // POP COUNT
  reg [2:0] pop_num;

  always @* begin
    if (take[3]) begin
      pop_num = 3'd4;
    end else if (take[2]) begin
      pop_num = 3'd3;
    end else if (take[1]) begin
      pop_num = 3'd2;
    end else begin
      pop_num = {2'b00, take[0]};
    end
  end

  // COUNT
  // Every outcome of the pop is formed from flops and the pop selects through AND-OR
  // terms, which synthesis does not fold back into one subtract behind the select.
  reg [5:0] count_reg;
  wire [5:0] count_pushed = count_reg + {3'b000, push_num};
  wire [4:0] pop_is = {
    take[3], take[2] && !take[3], take[1] && !take[2], take[0] && !take[1], !take[0]
  };
  wire [5:0] count_next = ({6{pop_is[0]}} & count_pushed) |
      ({6{pop_is[1]}} & (count_pushed - 6'd1)) | ({6{pop_is[2]}} & (count_pushed - 6'd2)) |
      ({6{pop_is[3]}} & (count_pushed - 6'd3)) | ({6{pop_is[4]}} & (count_pushed - 6'd4));

  always @(posedge clk) begin
    if (empty_now[0]) begin
      count_reg <= 6'd0;
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

  // WRITE POSITION
  // Every bank reads its own one-hot copy of the write position. The keep attribute on
  // each copy stops synthesis from merging the copies back into one.
  reg  [            2:0] write_pos_reg;
  wire [            2:0] write_pos_next = write_pos_reg + push_num;
  wire [BANKS*BANKS-1:0] write_sel;  // copy of bank b at [b*BANKS +: BANKS]

  always @(posedge clk) begin
    if (empty_now[0]) begin
      write_pos_reg <= 3'd0;
    end else begin
      write_pos_reg <= write_pos_next;
    end
  end

  genvar copy;

  generate
    for (copy = 0; copy < BANKS; copy = copy + 1) begin : g_write_sel
      reg [BANKS-1:0] sel_reg;

      (* keep *)
      always @(posedge clk) begin
        if (empty_now[1]) begin
          sel_reg <= {{(BANKS - 1) {1'b0}}, 1'b1};
        end else begin
          sel_reg <= {{(BANKS - 1) {1'b0}}, 1'b1} << write_pos_next;
        end
      end

      assign write_sel[copy*BANKS+:BANKS] = sel_reg;
    end
  endgenerate

  // HEAD POSITION
  // Each head slot has two one-hot copies of the head position: one for the class bits
  // and the pop, which start the packer's take chain, and one for the rest of the entry.
  // Slot j reads bank b when the head position is b - j.
  wire [HEAD_N*BANKS-1:0] data_sel;
  wire [HEAD_N*BANKS-1:0] class_sel;

  generate
    for (copy = 0; copy < HEAD_N; copy = copy + 1) begin : g_head_sel
      reg [BANKS-1:0] data_sel_reg;
      reg [BANKS-1:0] class_sel_reg;

      (* keep *)
      always @(posedge clk) begin
        if (empty_now[0]) begin
          data_sel_reg <= {{(BANKS - 1) {1'b0}}, 1'b1};
        end else begin
          data_sel_reg <= rotate_up(data_sel_reg, pop_num);
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (empty_now[2]) begin
          class_sel_reg <= {{(BANKS - 1) {1'b0}}, 1'b1};
        end else begin
          class_sel_reg <= rotate_up(class_sel_reg, pop_num);
        end
      end

      assign data_sel[copy*BANKS+:BANKS]  = data_sel_reg;
      assign class_sel[copy*BANKS+:BANKS] = class_sel_reg;
    end
  endgenerate

  // BANKS
  wire [BANKS*ENTRY_W-1:0] head_value;
  wire [        BANKS-1:0] popped;

  genvar bank;
  genvar slot;
  genvar position;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      // write select
      wire    [ PUSH_N-1:0] slot_hit;
      reg     [ENTRY_W-1:0] write_value;
      integer               push_index;

      for (slot = 0; slot < PUSH_N; slot = slot + 1) begin : g_hit
        assign slot_hit[slot] = write_sel[bank*BANKS+(bank-slot+BANKS)%BANKS] && (push_num > slot);
      end

      wire written = |slot_hit;

      always @* begin
        write_value = {ENTRY_W{1'b0}};
        for (push_index = 0; push_index < PUSH_N; push_index = push_index + 1) begin
          write_value = write_value |
              ({ENTRY_W{write_sel[bank*BANKS+(bank-push_index+BANKS)%BANKS]}} &
               push_entry[push_index*ENTRY_W+:ENTRY_W]);
        end
      end

      // pop select
      wire [HEAD_N-1:0] slot_popped;

      for (slot = 0; slot < HEAD_N; slot = slot + 1) begin : g_pop
        assign slot_popped[slot] = take[slot] && class_sel[slot*BANKS+(bank-slot+BANKS)%BANKS];
      end

      assign popped[bank] = |slot_popped;

      // pointers and fill
      reg  [BANK_DEPTH-1:0] wr_ptr_reg;
      reg  [BANK_DEPTH-1:0] rd_ptr_reg;
      reg  [           2:0] fill_reg;
      wire [BANK_DEPTH-1:0] rd_second = step_up(rd_ptr_reg);
      wire [           2:0] fill_written = fill_reg + {2'b00, written};
      wire [           2:0] fill_popped = fill_written - 3'd1;
      wire                  has_second = fill_reg >= 3'd2;
      wire                  step_second = popped[bank] && has_second;

      always @(posedge clk) begin
        if (empty_now[3+bank/4]) begin
          wr_ptr_reg <= {{(BANK_DEPTH - 1) {1'b0}}, 1'b1};
          rd_ptr_reg <= {{(BANK_DEPTH - 1) {1'b0}}, 1'b1};
          fill_reg   <= 3'd0;
        end else begin
          if (written) begin
            wr_ptr_reg <= step_up(wr_ptr_reg);
          end
          if (popped[bank]) begin
            rd_ptr_reg <= rd_second;
          end
          fill_reg <= ({3{popped[bank]}} & fill_popped) | ({3{!popped[bank]}} & fill_written);
        end
      end

      // storage
      wire [BANK_DEPTH*ENTRY_W-1:0] stored;

      for (position = 0; position < BANK_DEPTH; position = position + 1) begin : g_entry
        reg  [ENTRY_W-1:0] value_reg;
        wire               entry_clk;

        ysl_clock_gate #(
            .FLOPS(ENTRY_W)
        ) u_gate (
            .clk    (clk),
            .en     (written && wr_ptr_reg[position]),
            .test_en(cg_test_en),
            .gclk   (entry_clk)
        );

        always @(posedge entry_clk) begin
          value_reg <= write_value;
        end

        assign stored[position*ENTRY_W+:ENTRY_W] = value_reg;
      end

      reg     [ENTRY_W-1:0] second_value;
      integer               entry_index;

      always @* begin
        second_value = {ENTRY_W{1'b0}};
        for (entry_index = 0; entry_index < BANK_DEPTH; entry_index = entry_index + 1) begin
          second_value = second_value |
              ({ENTRY_W{rd_second[entry_index]}} & stored[entry_index*ENTRY_W+:ENTRY_W]);
        end
      end

      // head register
      // The register loads on a pop or on a write into an empty bank. It takes the second
      // entry when the pop leaves one in the bank, and otherwise the entry written in this
      // cycle, so the late pop drives one select.
      reg  [ENTRY_W-1:0] head_reg;
      wire               head_clk;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_head_gate (
          .clk    (clk),
          .en     (popped[bank] || (written && (fill_reg == 3'd0))),
          .test_en(cg_test_en),
          .gclk   (head_clk)
      );

      always @(posedge head_clk) begin
        head_reg <= step_second ? second_value : write_value;
      end

      assign head_value[bank*ENTRY_W+:ENTRY_W] = head_reg;
    end

    // HEAD WINDOW
    for (slot = 0; slot < HEAD_N; slot = slot + 1) begin : g_head
      reg     [ENTRY_W-1:0] value;
      integer               source;

      always @* begin
        value = {ENTRY_W{1'b0}};
        for (source = 0; source < BANKS; source = source + 1) begin
          value[ENTRY_W-1-:CLASS_W] = value[ENTRY_W-1-:CLASS_W] |
              ({CLASS_W{class_sel[slot*BANKS+(source-slot+BANKS)%BANKS]}} &
               head_value[source*ENTRY_W+ENTRY_W-1-:CLASS_W]);
          value[ENTRY_W-CLASS_W-1:0] = value[ENTRY_W-CLASS_W-1:0] |
              ({(ENTRY_W - CLASS_W) {data_sel[slot*BANKS+(source-slot+BANKS)%BANKS]}} &
               head_value[source*ENTRY_W+:ENTRY_W-CLASS_W]);
        end
      end

      assign head_entry[slot*ENTRY_W+:ENTRY_W] = value;
    end
  endgenerate

endmodule
