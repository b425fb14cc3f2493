[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I. kd_gq.v kd_gq_fv.sv --top kd_gq_fv
prep -top kd_gq_fv
memory_map
opt -fast

[files]
../rtl/kd_defs.vh
../rtl/kd_gq.v
kd_gq_fv.sv
