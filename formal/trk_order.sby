[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20
timeout 120

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
prep -top bnv_trk_order_fv
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/trk/bnv_trk_pkg.sv
../rtl/trk/bnv_trk_table.sv
../rtl/trk/bnv_trk_walker.sv
../rtl/trk/bnv_trk_pipe.sv
bnv_trk_order_fv.sv
