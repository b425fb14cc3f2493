[tasks]
bmc
deep
cover

[options]
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 22
cover: mode cover
cover: depth 22
timeout 900

[engines]
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
~deep: read_slang -I. kd_tl_part.v kd_tl.v kd_tl_fv.sv --top kd_tl_fv
deep: read_slang -I. -G PLAIN=1 kd_tl_part.v kd_tl.v kd_tl_fv.sv --top kd_tl_fv
prep -top kd_tl_fv
flatten
opt -fast

[files]
../rtl/kd_defs.vh
../rtl/kd_tl_part.v
../rtl/kd_tl.v
kd_tl_fv.sv
