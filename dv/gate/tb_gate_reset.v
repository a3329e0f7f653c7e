// Reset from X of ysl_top, netlist or RTL, with every control output checked for X and Z.
`timescale 1ns / 1ps
module tb_gate_reset;

  localparam NUM_CH = 8;
  localparam NUM_LANES = 4;
  localparam PHY_W = 64;
  localparam PHY_K_W = 8;

  // The specification asks for at least 8 cycles of a domain's own clock.
  localparam RESET_CYCLES = 12;
  localparam CHECK_CYCLES = 20000;  // core cycles after the last reset ends, +check_cycles=N
  localparam READY_LANE_CYCLES = 16;  // PHY ready about 200 ns after power-up
  localparam MESSAGES = 20;

  // CLOCKS
  // Core clock 96 MHz, lane TX clock at 6.25 Gb/s over 80, recovered clocks within 100 ppm
  // of the far end's lane TX clock, each with its own phase.
  localparam real CORE_HALF = 1000.0 / 96.0 / 2.0;
  localparam real LANE_HALF = 12.8 / 2.0;

  reg                          clk = 1'b0;
  reg                          tx_lane_clk = 1'b0;
  reg  [        NUM_LANES-1:0] rx_lane_clk = {NUM_LANES{1'b0}};

  initial begin
    #(3.1);
    forever #(CORE_HALF) clk = ~clk;
  end

  initial begin
    #(1.7);
    forever #(LANE_HALF) tx_lane_clk = ~tx_lane_clk;
  end

  initial begin
    #(0.9);
    forever #(LANE_HALF * (1.0 + 100.0e-6)) rx_lane_clk[0] = ~rx_lane_clk[0];
  end

  initial begin
    #(4.3);
    forever #(LANE_HALF * (1.0 - 100.0e-6)) rx_lane_clk[1] = ~rx_lane_clk[1];
  end

  initial begin
    #(2.2);
    forever #(LANE_HALF * (1.0 + 50.0e-6)) rx_lane_clk[2] = ~rx_lane_clk[2];
  end

  initial begin
    #(6.0);
    forever #(LANE_HALF * (1.0 - 50.0e-6)) rx_lane_clk[3] = ~rx_lane_clk[3];
  end

  // RESETS
  // Every reset is low from time zero and rises on a falling edge of its own clock after
  // RESET_CYCLES rising edges, so the first edge that sees it high is edge RESET_CYCLES + 1.
  integer core_edges = 0;
  integer tx_edges = 0;
  integer rx_edges[0:NUM_LANES-1];

  reg rst_n = 1'b0;
  reg tx_lane_rst_n = 1'b0;
  reg [NUM_LANES-1:0] rx_lane_rst_n = {NUM_LANES{1'b0}};
  reg [NUM_LANES-1:0] rx_released = {NUM_LANES{1'b0}};

  always @(posedge clk) core_edges = core_edges + 1;
  always @(negedge clk) if (core_edges >= RESET_CYCLES) rst_n <= 1'b1;

  always @(posedge tx_lane_clk) tx_edges = tx_edges + 1;
  always @(negedge tx_lane_clk) if (tx_edges >= RESET_CYCLES) tx_lane_rst_n <= 1'b1;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_rx
      initial rx_edges[lane] = 0;
      always @(posedge rx_lane_clk[lane]) begin
        rx_edges[lane] = rx_edges[lane] + 1;
        if (rx_lane_rst_n[lane]) rx_released[lane] <= 1'b1;
      end
      always @(negedge rx_lane_clk[lane]) if (rx_edges[lane] >= RESET_CYCLES) rx_lane_rst_n[lane] <= 1'b1;
    end
  endgenerate

  // IDLE INPUTS
  // No APB access, no source beat, sinks ready, scan off. The PHY sees no signal and
  // is ready once its lane has been out of power-down for READY_LANE_CYCLES.
  wire [NUM_LANES-1:0] phy_powerdown;
  reg  [NUM_LANES-1:0] phy_ready = {NUM_LANES{1'b0}};
  integer              ready_count[0:NUM_LANES-1];

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_phy
      initial ready_count[lane] = 0;
      always @(posedge tx_lane_clk) begin
        if (phy_powerdown[lane] !== 1'b0) begin
          ready_count[lane] = 0;
          phy_ready[lane] <= 1'b0;
        end else if (ready_count[lane] < READY_LANE_CYCLES) begin
          ready_count[lane] = ready_count[lane] + 1;
        end else begin
          phy_ready[lane] <= 1'b1;
        end
      end
    end
  endgenerate

  wire [             31:0] s_apb_prdata;
  wire                     s_apb_pready;
  wire                     s_apb_pslverr;
  wire                     irq;
  wire [       NUM_CH-1:0] s_axis_tready;
  wire [    NUM_CH*64-1:0] m_axis_tdata;
  wire [     NUM_CH*8-1:0] m_axis_tkeep;
  wire [       NUM_CH-1:0] m_axis_tlast;
  wire [       NUM_CH-1:0] m_axis_tuser;
  wire [       NUM_CH-1:0] m_axis_tvalid;
  wire                     s_bc_tready;
  wire [             63:0] m_bc_tdata;
  wire                     m_bc_tvalid;
  wire [NUM_LANES*PHY_W-1:0] phy_tx_data;
  wire [NUM_LANES*PHY_K_W-1:0] phy_tx_k;

  ysl_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_lane_clk  (tx_lane_clk),
      .tx_lane_rst_n(tx_lane_rst_n),
      .rx_lane_clk  (rx_lane_clk),
      .rx_lane_rst_n(rx_lane_rst_n),
      .cg_test_en   (1'b0),
      .s_apb_paddr  (12'h000),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_pwdata (32'h0),
      .s_apb_pstrb  (4'h0),
      .s_apb_pprot  (3'h0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .s_axis_tdata ({NUM_CH * 64{1'b0}}),
      .s_axis_tkeep ({NUM_CH * 8{1'b0}}),
      .s_axis_tlast ({NUM_CH{1'b0}}),
      .s_axis_tuser ({NUM_CH{1'b0}}),
      .s_axis_tvalid({NUM_CH{1'b0}}),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({NUM_CH{1'b1}}),
      .s_bc_tdata   (64'h0),
      .s_bc_tvalid  (1'b0),
      .s_bc_tready  (s_bc_tready),
      .m_bc_tdata   (m_bc_tdata),
      .m_bc_tvalid  (m_bc_tvalid),
      .m_bc_tready  (1'b1),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_k     (phy_tx_k),
      .phy_rx_data  ({NUM_LANES * PHY_W{1'b0}}),
      .phy_rx_k     ({NUM_LANES * PHY_K_W{1'b0}}),
      .phy_rx_err   ({NUM_LANES * PHY_K_W{1'b0}}),
      .phy_powerdown(phy_powerdown),
      .phy_ready    (phy_ready),
      .phy_sigdet   ({NUM_LANES{1'b0}})
  );

  // CHECKS
  // Outputs are sampled at the falling edge of their clock, so a sample holds what the
  // rising edge before it produced. The ports driven inactive in reset are checked for
  // their reset values from the second edge with the reset port low up to the edge that
  // first sees it high, and every control output must be known from the second edge on.
  // TDATA, TKEEP, TLAST and TUSER of a receive channel, m_bc_tdata and s_apb_prdata are
  // AXI4-Stream and APB4 payload, checked only in the cycles that they qualify.
  integer check_cycles;
  integer errors = 0;
  integer core_samples = 0;
  integer tx_samples = 0;
  integer payload_unknown = 0;  // samples with unqualified payload at X or Z
  integer last_release = -1;  // core edge by which every reset had ended
  integer channel;
  integer sample_errors;
  reg     start_unknown = 1'b0;
  integer tx_sample_errors;

  task fail;
    input [8*80-1:0] what;
    input [8*40-1:0] clock_name;
    input integer edge_count;
    begin
      errors = errors + 1;
      if (errors <= MESSAGES) $display("ERROR %0t ps, %0s edge %0d: %0s", $time, clock_name, edge_count, what);
    end
  endtask

  initial begin
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = CHECK_CYCLES;
  end

  // The outputs after the first edge show that the run starts from X.
  always @(negedge clk) begin
    if (core_edges == 1)
      start_unknown = ^{s_axis_tready, m_axis_tvalid, s_bc_tready, m_bc_tvalid, s_apb_pready, s_apb_pslverr, irq,
                        phy_powerdown} === 1'bx;
    if (core_edges >= 2) begin
      core_samples = core_samples + 1;
      sample_errors = errors;

      // in reset, values of the specification
      if (core_edges <= RESET_CYCLES + 1) begin
        if (s_axis_tready !== {NUM_CH{1'b0}}) fail("s_axis_tready not low in core reset", "clk", core_edges);
        if (m_axis_tvalid !== {NUM_CH{1'b0}}) fail("m_axis_tvalid not low in core reset", "clk", core_edges);
        if (s_bc_tready !== 1'b0) fail("s_bc_tready not low in core reset", "clk", core_edges);
        if (m_bc_tvalid !== 1'b0) fail("m_bc_tvalid not low in core reset", "clk", core_edges);
        if (s_apb_pready !== 1'b0) fail("s_apb_pready not low in core reset", "clk", core_edges);
        if (s_apb_pslverr !== 1'b0) fail("s_apb_pslverr not low in core reset", "clk", core_edges);
        if (irq !== 1'b0) fail("irq not low in core reset", "clk", core_edges);
        if (phy_powerdown !== {NUM_LANES{1'b1}}) fail("phy_powerdown not high in core reset", "clk", core_edges);
      end

      // AXI4-Stream handshakes
      if (^s_axis_tready === 1'bx) fail("s_axis_tready unknown", "clk", core_edges);
      if (^m_axis_tvalid === 1'bx) fail("m_axis_tvalid unknown", "clk", core_edges);
      if (^s_bc_tready === 1'bx) fail("s_bc_tready unknown", "clk", core_edges);
      if (^m_bc_tvalid === 1'bx) fail("m_bc_tvalid unknown", "clk", core_edges);

      // APB handshake and error, interrupt
      if (^s_apb_pready === 1'bx) fail("s_apb_pready unknown", "clk", core_edges);
      if (^s_apb_pslverr === 1'bx) fail("s_apb_pslverr unknown", "clk", core_edges);
      if (^irq === 1'bx) fail("irq unknown", "clk", core_edges);

      // PHY power-down
      if (^phy_powerdown === 1'bx) fail("phy_powerdown unknown", "clk", core_edges);

      // packet end, error end and data of a receive beat while m_axis_tvalid is high
      for (channel = 0; channel < NUM_CH; channel = channel + 1) begin
        if (m_axis_tvalid[channel] === 1'b1) begin
          if (^m_axis_tlast[channel] === 1'bx) fail("m_axis_tlast unknown while valid", "clk", core_edges);
          if (^m_axis_tuser[channel] === 1'bx) fail("m_axis_tuser unknown while valid", "clk", core_edges);
          if (^m_axis_tdata[channel*64+:64] === 1'bx) fail("m_axis_tdata unknown while valid", "clk", core_edges);
          if (^m_axis_tkeep[channel*8+:8] === 1'bx) fail("m_axis_tkeep unknown while valid", "clk", core_edges);
        end
      end
      if (m_bc_tvalid === 1'b1 && ^m_bc_tdata === 1'bx) fail("m_bc_tdata unknown while valid", "clk", core_edges);
      if (s_apb_pready === 1'b1 && ^s_apb_prdata === 1'bx) fail("s_apb_prdata unknown while ready", "clk", core_edges);
      if (^{m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, m_bc_tdata, s_apb_prdata} === 1'bx)
        payload_unknown = payload_unknown + 1;

      if (errors > sample_errors && sample_errors < MESSAGES)
        $display("  s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b m_axis_tuser %b s_bc_tready %b m_bc_tvalid %b",
                 s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, s_bc_tready, m_bc_tvalid,
                 "\n  s_apb_pready %b s_apb_pslverr %b irq %b phy_powerdown %b", s_apb_pready, s_apb_pslverr, irq,
                 phy_powerdown);
    end
  end

  // PHY transmit words carry a word in every lane clock and have no valid, so they are
  // control outputs in full.
  always @(negedge tx_lane_clk) begin
    if (tx_edges >= 2) begin
      tx_samples = tx_samples + 1;
      tx_sample_errors = errors;
      if (tx_edges <= RESET_CYCLES + 1 && (phy_tx_data !== {NUM_LANES * PHY_W{1'b0}} || phy_tx_k !== {NUM_LANES * PHY_K_W{1'b0}}))
        fail("phy_tx_data or phy_tx_k not zero in lane TX reset", "tx_lane_clk", tx_edges);
      if (^phy_tx_data === 1'bx) fail("phy_tx_data unknown", "tx_lane_clk", tx_edges);
      if (^phy_tx_k === 1'bx) fail("phy_tx_k unknown", "tx_lane_clk", tx_edges);
      if (errors > tx_sample_errors && tx_sample_errors < MESSAGES)
        $display("  phy_tx_data %h phy_tx_k %h", phy_tx_data, phy_tx_k);
    end
  end

  // RUN LENGTH
  // The run ends check_cycles core cycles after the edge by which the core, lane TX and
  // every lane RX domain had all left reset (the edge after its port was first seen high).
  always @(posedge clk) begin
    if (last_release < 0 && rst_n && tx_lane_rst_n && &rx_released && core_edges > RESET_CYCLES + 2)
      last_release = core_edges;
    if (last_release >= 0 && core_edges == last_release + check_cycles) begin
      #(1.0);
      $display("gate-reset: %0d core and %0d lane TX samples, %0d core cycles after the resets ended",
               core_samples, tx_samples, check_cycles);
      $display("gate-reset: control outputs unknown after the first core edge: %0s",
               start_unknown ? "yes" : "no");
      $display("gate-reset: phy_powerdown %b, samples with unqualified payload unknown: %0d", phy_powerdown,
               payload_unknown);
      if (errors) $fatal(1, "FAIL gate-reset: %0d checks failed", errors);
      $display("PASS gate-reset");
      $finish;
    end
  end

endmodule
