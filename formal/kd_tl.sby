[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 22
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. kd_tl_part.v kd_tl.v kd_tl_fv.sv --top kd_tl_fv
prep -top kd_tl_fv
memory_map
flatten
opt -fast

[files]
../rtl/kd_defs.vh
../rtl/kd_tl_part.v
../rtl/kd_tl.v
kd_tl_fv.sv
