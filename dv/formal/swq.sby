[tasks]
count
watch
fire

[options]
count: mode prove
watch: mode bmc
watch: depth 10
fire: mode bmc
fire: depth 37

[engines]
count: abc pdr
watch: smtbmc yices
fire: smtbmc yices

[script]
verilog_defaults -add -I rtl/include
count: read_verilog -sv -formal -DTMO_FV_COUNT -DTMO_FV_OCCUPANCY tmo_fv_swq.sv
watch: read_verilog -sv -formal -DTMO_FV_WATCH tmo_fv_swq.sv
fire: read_verilog -sv -formal -DTMO_FV_FIRE tmo_fv_swq.sv
hierarchy -libdir rtl -top tmo_fv_swq
prep -top tmo_fv_swq
flatten
opt_clean

[files]
tmo_fv_swq.sv
rtl ../../rtl
