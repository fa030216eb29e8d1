[tasks]
flow
compare
stage
ranges
written
order
cover

[options]
flow: mode prove
compare: mode prove
stage: mode prove
ranges: mode prove
written: mode prove
order: mode prove
flow: depth 1
compare: depth 1
stage: depth 1
ranges: depth 1
written: depth 1
order: depth 1
cover: mode cover
cover: depth 20
timeout 600

[engines]
flow: smtbmc bitwuzla
compare: smtbmc bitwuzla
stage: smtbmc bitwuzla
ranges: smtbmc bitwuzla
written: smtbmc bitwuzla
order: smtbmc bitwuzla
cover: smtbmc boolector

[script]
flow: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=1 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
compare: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=2 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
stage: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=3 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
ranges: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=4 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
written: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=5 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
order: read_slang -DSYNTHESIS -DFORMAL -DFV_GROUP=6 bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
cover: read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_trk_pkg.sv bnv_trk_group.sv bnv_trk_table.sv bnv_trk_walker.sv bnv_trk_pipe.sv bnv_trk_order_fv.sv --top bnv_trk_order_fv
prep -top bnv_trk_order_fv
~cover: cutpoint bnv_trk_order_fv/w:u_pipe.step_valid bnv_trk_order_fv/w:u_pipe.step_entry
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/trk/bnv_trk_pkg.sv
../rtl/trk/bnv_trk_group.sv
../rtl/trk/bnv_trk_table.sv
../rtl/trk/bnv_trk_walker.sv
../rtl/trk/bnv_trk_pipe.sv
bnv_trk_order_fv.sv
