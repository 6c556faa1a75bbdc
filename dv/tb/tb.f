+incdir+.
../checkers/tmo_dpd_chk.sv
../checkers/tmo_in_chk.sv
../checkers/tmo_bfg_chk.sv
../checkers/tmo_cnv_chk.sv
../checkers/tmo_out_chk.sv
../checkers/tmo_axil_chk.sv
../checkers/tmo_lms_chk.sv
../checkers/tmo_adp_chk.sv
tb_if.sv
tb_pkg.sv
tb_adp_probe.sv
tb_top.sv
