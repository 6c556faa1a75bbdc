[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -y rtl --libext .v --top tmo_fv_lms_seq tmo_fv_lms_seq.sv
prep -top tmo_fv_lms_seq
flatten
opt_clean

[files]
tmo_fv_lms_seq.sv
rtl ../../rtl
