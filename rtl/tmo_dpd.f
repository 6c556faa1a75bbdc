+incdir+include
tmo_rst_sync.v
tmo_swq_dist.v
tmo_swq.v
tmo_txon_dly.v
tmo_in.v
tmo_bfg_cordic.v
tmo_bfg_term.v
tmo_bfg_hist.v
tmo_bfg_lane.v
tmo_bfg.v
tmo_cnv_tree.v
tmo_cnv_slice.v
tmo_cnv_rd.v
tmo_cnv_bank.v
tmo_cnv.v
tmo_out.v
tmo_csr_axil.v
tmo_csr_satcnt.v
tmo_csr_adpwin.v
tmo_csr.v
tmo_adp_none.v
tmo_dpd.v
