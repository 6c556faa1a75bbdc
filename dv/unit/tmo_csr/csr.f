+incdir+../../../rtl/include
../../../rtl/tmo_csr_axil.v
../../../rtl/tmo_csr_satcnt.v
../../../rtl/tmo_csr_adpwin.v
../../../rtl/tmo_csr.v
../../checkers/tmo_axil_chk.sv
