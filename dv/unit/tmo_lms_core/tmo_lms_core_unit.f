+incdir+../../../rtl/include
../../../rtl/tmo_bfg_cordic.v
../../../rtl/tmo_cnv_csa.v
../../../rtl/tmo_bfg_add.v
../../../rtl/tmo_booth_rows.v
../../../rtl/tmo_bfg_recode.v
../../../rtl/tmo_bfg_mul.v
../../../rtl/tmo_bfg_booth.v
../../../rtl/tmo_bfg_sq.v
../../../rtl/tmo_bfg_term.v
../../../rtl/tmo_bfg_hist.v
../../../rtl/tmo_bfg_lane.v
../../../rtl/tmo_bfg.v
../../../rtl/tmo_lms_mul.v
../../../rtl/tmo_lms_fifo.v
../../../rtl/tmo_lms_acc.v
../../../rtl/tmo_lms_pre.v
../../../rtl/tmo_lms_dot.v
../../../rtl/tmo_lms_ldl.v
../../../rtl/tmo_lms_tree.v
../../../rtl/tmo_lms_wsum.v
../../../rtl/tmo_lms_upd.v
../../../rtl/tmo_lms_pred.v
../../../rtl/tmo_lms_mac.v
../../../rtl/tmo_lms_dc.v
../../../rtl/tmo_lms_core.v
../../checkers/tmo_lms_core_chk.sv
tb_tmo_lms_core.sv
