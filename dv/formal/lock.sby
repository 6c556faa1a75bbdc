[options]
mode prove

[engines]
abc pdr

[script]
verilog_defaults -add -I rtl/include
read_verilog -sv -formal tmo_fv_lock.sv
hierarchy -libdir rtl -top tmo_fv_lock
prep -top tmo_fv_lock
flatten
opt_clean

[files]
tmo_fv_lock.sv
rtl ../../rtl
