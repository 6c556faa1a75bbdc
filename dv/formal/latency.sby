[tasks]
full
nocross
noadp

[options]
mode prove

[engines]
abc pdr

[script]
full:    read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=1 -G ADP_EN=1 --blackboxed-module tmo_swq --top tmo_fv_latency tmo_fv_latency.sv
nocross: read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=0 -G ADP_EN=1 --blackboxed-module tmo_swq --top tmo_fv_latency tmo_fv_latency.sv
noadp:   read_slang -I rtl/include -y rtl --libext .v -G CROSS_EN=1 -G ADP_EN=0 --blackboxed-module tmo_swq --top tmo_fv_latency tmo_fv_latency.sv
# The swap queue is cut out and its outputs are left free in every clock,
# because the frontend drives a function's local variable from every call.
# A proof over free values covers whatever the queue gives.
delete t:tmo_swq
setundef -undriven -anyseq
# The frontend marks some datapath registers keep, which holds the whole
# datapath in the model. None of them reaches the property.
setattr -unset keep t:*dff*
prep -top tmo_fv_latency
flatten
opt_clean

[files]
tmo_fv_latency.sv
rtl ../../rtl
