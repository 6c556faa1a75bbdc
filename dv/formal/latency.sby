[tasks]
full
nocross
noadp

[options]
mode prove

[engines]
abc pdr

[script]
full:    read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=1 -G ADP_EN=1 --top tmo_fv_latency tmo_fv_latency.sv
nocross: read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=0 -G ADP_EN=1 --top tmo_fv_latency tmo_fv_latency.sv
noadp:   read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=1 -G ADP_EN=0 --top tmo_fv_latency tmo_fv_latency.sv
prep -top tmo_fv_latency
flatten
opt_clean

[files]
tmo_fv_latency.sv
rtl ../../rtl
