[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. kd_gq.v kd_gq_fv.sv --top kd_gq_fv
prep -top kd_gq_fv

[files]
../rtl/kd_defs.vh
../rtl/kd_gq.v
kd_gq_fv.sv
