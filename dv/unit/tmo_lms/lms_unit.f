+incdir+../../../rtl/include
../../../rtl/tmo_lms_regs.v
../../../rtl/tmo_lms_seq.v
../../../rtl/tmo_lms_wb.v
../../../rtl/tmo_lms.v
../../checkers/tmo_lms_chk.sv
tb_lms_pkg.sv
tmo_lms_core_standin.sv
tb_lms_in.sv
tb_lms_cnv.sv
tb_lms_cap.sv
tb_lms_aln.sv
tb_tmo_lms.sv
tb_tmo_lms_nocross.sv
