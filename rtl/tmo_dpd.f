+incdir+include
tmo_rst_sync.v
tmo_swq_dist.v
tmo_swq.v
tmo_txon_dly.v
tmo_in.v
tmo_bfg_cordic.v
tmo_bfg_add.v
tmo_booth_rows.v
tmo_bfg_recode.v
tmo_bfg_mul.v
tmo_bfg_booth.v
tmo_bfg_sq.v
tmo_bfg_term.v
tmo_bfg_hist.v
tmo_bfg_lane.v
tmo_bfg.v
tmo_cnv_csa.v
tmo_cnv_mul.v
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
tmo_ram_sp.v
tmo_cap_wr.v
tmo_cap.v
tmo_aln_recode.v
tmo_aln_bmul.v
tmo_aln_q8.v
tmo_aln_lag.v
tmo_aln_coarse.v
tmo_aln_sq.v
tmo_aln_wmul.v
tmo_aln_far_sum.v
tmo_aln_farrow.v
tmo_aln_pow8.v
tmo_aln_acc.v
tmo_aln_corr3.v
tmo_aln_err.v
tmo_aln_fine.v
tmo_aln_gain.v
tmo_aln.v
tmo_div.v
tmo_lms_mul.v
tmo_lms_fifo.v
tmo_lms_acc.v
tmo_lms_pre.v
tmo_lms_dot.v
tmo_lms_ldl.v
tmo_lms_tree.v
tmo_lms_wsum.v
tmo_lms_upd.v
tmo_lms_pred.v
tmo_lms_mac.v
tmo_lms_dc.v
tmo_lms_core.v
tmo_lms_regs.v
tmo_lms_seq.v
tmo_lms_wb.v
tmo_lms.v
tmo_adp.v
tmo_dpd.v
