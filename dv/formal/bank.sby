[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -y rtl --libext .v -G TERMS=1 --top tmo_fv_bank tmo_fv_bank.sv
prep -top tmo_fv_bank
flatten
opt_clean

[files]
tmo_fv_bank.sv
rtl ../../rtl
