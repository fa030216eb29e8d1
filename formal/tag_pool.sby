[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_ram_1r1w.sv bnv_tag_pool.sv bnv_tag_pool_fv.sv --top bnv_tag_pool_fv
prep -top bnv_tag_pool_fv
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/common/bnv_ram_1r1w.sv
../rtl/cmd/bnv_tag_pool.sv
bnv_tag_pool_fv.sv
