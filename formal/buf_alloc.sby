[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 120

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_buf_alloc.sv bnv_buf_alloc_fv.sv --top bnv_buf_alloc_fv
prep -top bnv_buf_alloc_fv
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/buf/bnv_buf_alloc.sv
bnv_buf_alloc_fv.sv
