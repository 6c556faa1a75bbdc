+incdir+../../../rtl/include
../../../rtl/tmo_swq_dist.v
../../../rtl/tmo_swq.v
../../../rtl/tmo_txon_dly.v
../../../rtl/tmo_in.v
../../checkers/tmo_in_chk.sv
tmo_in_ref_pkg.sv
tb_tmo_in.sv
