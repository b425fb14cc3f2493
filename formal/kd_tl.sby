[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I. kd_tl_part.v kd_tl.v kd_tl_fv.sv --top kd_tl_fv
prep -top kd_tl_fv

[files]
../rtl/kd_defs.vh
../rtl/kd_tl_part.v
../rtl/kd_tl.v
kd_tl_fv.sv
