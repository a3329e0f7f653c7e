[gold]
read_slang -Igold/rtl gold/rtl/lib/ysl_clock_gate.v gold/rtl/lib/ysl_reset_copy.v gold/rtl/ysl_rxchk_demux.v --top ysl_rxchk_demux
prep -top ysl_rxchk_demux
memory_map
opt_clean
# The read-pointer copies start from their reset value, so the proof covers
# every state reached after a reset.
setattr -set init 4'b0001 w:rd_hot_reg*

[gate]
read_slang -Irepo/rtl repo/rtl/lib/ysl_clock_gate.v repo/rtl/lib/ysl_reset_copy.v repo/rtl/ysl_rxchk_demux.v --top ysl_rxchk_demux
prep -top ysl_rxchk_demux
memory_map
opt_clean
setattr -set init 4'b0001 w:rd_hot_reg*

# Unmatched, the copies stay whole inside each partition that reads them.
[match ysl_rxchk_demux]
gold-nomatch rd_hot_reg*
gate-nomatch rd_hot_reg*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
