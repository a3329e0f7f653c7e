+incdir+rtl
-f rtl/lib/lib.f
rtl/ysl_vcbuf.v
rtl/ysl_qos.v
rtl/ysl_txfrm.v
rtl/ysl_retry.v
rtl/ysl_rxchk.v
rtl/ysl_bond.v
rtl/ysl_lane.v
rtl/ysl_mgmt_link.v
rtl/ysl_mgmt.v
rtl/ysl_top.v
