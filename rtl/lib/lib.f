+incdir+rtl/lib
rtl/lib/ysl_clock_gate.v
rtl/lib/ysl_sync.v
rtl/lib/ysl_reset_copy.v
rtl/lib/ysl_ram_1p.v
rtl/lib/ysl_ram_2p.v
rtl/lib/ysl_async_fifo.v
