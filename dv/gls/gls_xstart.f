+incdir+../../rtl/include
tb_gls_xstart.sv
