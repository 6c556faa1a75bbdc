[tasks]
addr3
addr4

[options]
mode prove

[engines]
abc pdr

[script]
addr3: read_slang -I rtl/include -y rtl --libext .v -G ADDR_W=3 --top tmo_fv_cap tmo_fv_cap.sv
addr4: read_slang -I rtl/include -y rtl --libext .v -G ADDR_W=4 --top tmo_fv_cap tmo_fv_cap.sv
prep -top tmo_fv_cap
flatten
opt_clean

[files]
tmo_fv_cap.sv
rtl ../../rtl
