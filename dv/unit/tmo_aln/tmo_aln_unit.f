+incdir+../../../rtl/include
../../../rtl/tmo_cnv_csa.v
../../../rtl/tmo_bfg_add.v
../../../rtl/tmo_booth_rows.v
../../../rtl/tmo_bfg_mul.v
../../../rtl/tmo_bfg_recode.v
../../../rtl/tmo_bfg_booth.v
../../../rtl/tmo_aln_recode.v
../../../rtl/tmo_aln_bmul.v
../../../rtl/tmo_aln_q8.v
../../../rtl/tmo_aln_lag.v
../../../rtl/tmo_aln_coarse.v
../../../rtl/tmo_aln_sq.v
../../../rtl/tmo_aln_wmul.v
../../../rtl/tmo_aln_far_sum.v
../../../rtl/tmo_aln_farrow.v
../../../rtl/tmo_aln_pow8.v
../../../rtl/tmo_aln_acc.v
../../../rtl/tmo_aln_corr3.v
../../../rtl/tmo_aln_err.v
../../../rtl/tmo_aln_fine.v
../../../rtl/tmo_aln_gain.v
../../../rtl/tmo_aln.v
../../../rtl/tmo_div.v
../../checkers/tmo_aln_chk.sv
../../checkers/tmo_div_chk.sv
tb_tmo_aln.sv
