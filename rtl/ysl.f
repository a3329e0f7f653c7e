+incdir+rtl
-f rtl/lib/lib.f
rtl/ysl_vcbuf_txin.v
rtl/ysl_vcbuf_tx.v
rtl/ysl_vcbuf_rxout.v
rtl/ysl_vcbuf_rx.v
rtl/ysl_vcbuf_msgfifo.v
rtl/ysl_vcbuf_bc.v
rtl/ysl_vcbuf.v
rtl/ysl_qos.v
rtl/ysl_txfrm_crc.v
rtl/ysl_txfrm_queue.v
rtl/ysl_txfrm_src.v
rtl/ysl_txfrm_pack.v
rtl/ysl_txfrm_finish.v
rtl/ysl_txfrm.v
rtl/ysl_retry_replay.v
rtl/ysl_retry.v
rtl/ysl_rxchk.v
rtl/ysl_rxchk_demux.v
rtl/ysl_rxchk_unfrm.v
rtl/ysl_rxchk_assemble.v
rtl/ysl_rxchk_anls.v
rtl/ysl_rxchk_judge.v
rtl/ysl_rxchk_hold.v
rtl/ysl_bond_ctrl.v
rtl/ysl_bond_tx.v
rtl/ysl_bond_rx.v
rtl/ysl_bond.v
rtl/ysl_lane_txfifo.v
rtl/ysl_lane_ccfifo.v
rtl/ysl_lane_tx.v
rtl/ysl_lane_rx.v
rtl/ysl_lane_ctrl.v
rtl/ysl_lane.v
rtl/ysl_mgmt_link.v
rtl/ysl_mgmt.v
rtl/ysl_top.v
