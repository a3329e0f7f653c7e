# Moves every flop behind a ysl_clock_gate onto clk with the gate enable as its clock
# enable, so the proof runs one step per cycle instead of modelling the gate latch.
# The sby script enters the wrapper module with cd before it calls this script.
yosys opt_clean
yosys select -write ungate_gates.txt w:*.enable_latch
set gates [split [string trim [read [open ungate_gates.txt]]] "\n"]
set index 0
foreach gate $gates {
  set wire [lindex [split $gate "/"] 1]
  set prefix [string range $wire 0 end-13]
  yosys rename $wire ungate_latch_$index
  yosys rename ${prefix}.en ungate_en_$index
  yosys rename -enumerate -pattern ungate_flop_${index}_% w:ungate_latch_$index %co1 t:\$and %i %co1 %co1:+\[CLK\] t:\$dff %i
  yosys select -write ungate_flops.txt w:ungate_latch_$index %co1 t:\$and %i %co1 %co1:+\[CLK\] t:\$dff %i
  foreach flop [split [string trim [read [open ungate_flops.txt]]] "\n"] {
    if {$flop eq ""} continue
    set cell [lindex [split $flop "/"] 1]
    yosys chtype -set \$dffe c:$cell
    yosys setparam -set EN_POLARITY 1 c:$cell
    yosys connect -port $cell EN ungate_en_$index
    yosys connect -port $cell CLK clk
  }
  incr index
}
yosys opt_clean
yosys select -assert-none t:\$dlatch
