[tasks]
adp
noadp

[options]
mode prove

[engines]
abc pdr

[script]
adp:   read_slang -I rtl/include -y rtl --libext .v -G ADP_EN=1 --top tmo_fv_axil tmo_fv_axil.sv
noadp: read_slang -I rtl/include -y rtl --libext .v -G ADP_EN=0 --top tmo_fv_axil tmo_fv_axil.sv
prep -top tmo_fv_axil
flatten
opt_clean

[files]
tmo_fv_axil.sv
rtl ../../rtl
