+incdir+../../../rtl/include
../../../rtl/tmo_ram_sp.v
../../../rtl/tmo_cap_wr.v
../../../rtl/tmo_cap.v
../../checkers/tmo_cap_chk.sv
tmo_cap_ref_pkg.sv
tb_tmo_cap.sv
