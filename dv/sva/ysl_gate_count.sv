// Clock gate activity counters for the power measurement of the link testbench.

// The figure counts, for every ysl_clock_gate, the cycles of its own clk with en | test_en low,
// weighted by its FLOPS. The testbench adds the storage and pipeline flops on free-running clocks
// as never disabled. It leaves out control state on free-running clocks, the RAM macros (selected
// only on access, and not flops), and cycles in which a lane clock has stopped.
package ysl_gate_count_pkg;
  bit window_open = 1'b0;  // set from C++ once per run
endpackage

// WINDOW CONTROL
module ysl_gate_window (
    input wire       clk,
    input wire       tx_lane_clk,
    input wire [3:0] rx_lane_clk
);
  import "DPI-C" context function void ysl_gate_window_register();
  export "DPI-C" function ysl_gate_window_set;
  export "DPI-C" function ysl_gate_window_read;

  longint core_cycles = 0;
  longint tx_cycles = 0;

  function automatic void ysl_gate_window_set(input bit open);
    ysl_gate_count_pkg::window_open = open;
  endfunction

  function automatic void ysl_gate_window_read(output longint core, output longint tx,
                                               output longint rx0, output longint rx1,
                                               output longint rx2, output longint rx3);
    core = core_cycles;
    tx   = tx_cycles;
    rx0  = g_rx[0].cycles;
    rx1  = g_rx[1].cycles;
    rx2  = g_rx[2].cycles;
    rx3  = g_rx[3].cycles;
  endfunction

  initial ysl_gate_window_register();

  // DOMAIN CYCLES
  always @(posedge clk) if (ysl_gate_count_pkg::window_open) core_cycles <= core_cycles + 1;

  always @(posedge tx_lane_clk) if (ysl_gate_count_pkg::window_open) tx_cycles <= tx_cycles + 1;

  for (genvar lane = 0; lane < 4; lane++) begin : g_rx
    longint cycles = 0;
    always @(posedge rx_lane_clk[lane]) if (ysl_gate_count_pkg::window_open) cycles <= cycles + 1;
  end
endmodule

// PER-GATE COUNTER
module ysl_gate_count #(
    parameter int FLOPS = 1
) (
    input wire clk,
    input wire gclk
);
  import "DPI-C" context function void ysl_gate_count_register(input int flops);
  export "DPI-C" function ysl_gate_count_read;

  longint total_cycles = 0;
  longint enabled_cycles = 0;

  function automatic void ysl_gate_count_read(output longint disabled, output longint total);
    disabled = total_cycles - enabled_cycles;
    total    = total_cycles;
  endfunction

  initial ysl_gate_count_register(FLOPS);

  // A cycle of clk without a gclk pulse is a cycle with en | test_en low before the edge. The
  // pulses are counted instead of the enable, because sampling 800 scattered enable nets on
  // every edge slowed the long power runs by a fifth.
  always @(posedge clk) if (ysl_gate_count_pkg::window_open) total_cycles <= total_cycles + 1;

  always @(posedge gclk) if (ysl_gate_count_pkg::window_open) enabled_cycles <= enabled_cycles + 1;
endmodule
