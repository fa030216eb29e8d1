[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
timeout 1200

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_fifo.sv bnv_walk_pkg.sv bnv_walk_seg.sv bnv_xerr_reset_fv.sv --top bnv_xerr_reset_fv
prep -top bnv_xerr_reset_fv
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/common/bnv_fifo.sv
../rtl/walk/bnv_walk_pkg.sv
../rtl/walk/bnv_walk_seg.sv
bnv_xerr_reset_fv.sv
