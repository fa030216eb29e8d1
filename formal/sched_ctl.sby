[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
timeout 120

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -DFORMAL bnv_pkg.sv bnv_sched_pkg.sv bnv_fifo.sv bnv_ram_1r1w.sv bnv_sched_ram_fifo.sv bnv_sched_cam.sv bnv_sched_count.sv bnv_sched_ctl.sv bnv_sched_ctl_fv.sv --top bnv_sched_ctl_fv
prep -top bnv_sched_ctl_fv
memory_map
opt -fast

[files]
../rtl/pkg/bnv_pkg.sv
../rtl/sched/bnv_sched_pkg.sv
../rtl/common/bnv_fifo.sv
../rtl/common/bnv_ram_1r1w.sv
../rtl/sched/bnv_sched_ram_fifo.sv
../rtl/sched/bnv_sched_cam.sv
../rtl/sched/bnv_sched_count.sv
../rtl/sched/bnv_sched_ctl.sv
bnv_sched_ctl_fv.sv
