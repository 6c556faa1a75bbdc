+define+TB_GATE_LEVEL
+incdir+../tb
+incdir+../../rtl/include
../tb/tb_if.sv
../tb/tb_pkg.sv
../tb/tb_top.sv
