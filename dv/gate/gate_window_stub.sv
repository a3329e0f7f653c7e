// Stand-in for the clock gate counters of the link testbench on a flat netlist.

// The counters of dv/sva bind to ysl_clock_gate, which the netlist no longer has. The
// testbench links against their DPI exports, so this module gives the same exports and
// registers nothing. A test that opens the counting window then fails, because no window
// is registered, and the power tests are not run on the netlist.
module ysl_gate_window_stub;
  export "DPI-C" function ysl_gate_window_set;
  export "DPI-C" function ysl_gate_window_read;
  export "DPI-C" function ysl_gate_count_read;

  function automatic void ysl_gate_window_set(input bit open);
  endfunction

  function automatic void ysl_gate_window_read(output longint core, output longint tx, output longint rx0,
                                               output longint rx1, output longint rx2, output longint rx3);
    core = 0;
    tx   = 0;
    rx0  = 0;
    rx1  = 0;
    rx2  = 0;
    rx3  = 0;
  endfunction

  function automatic void ysl_gate_count_read(output longint disabled, output longint total);
    disabled = 0;
    total    = 0;
  endfunction
endmodule

bind ysl_top ysl_gate_window_stub u_gate_window ();
