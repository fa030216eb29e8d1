rtl/pkg/bnv_pkg.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_ram_sp.sv
rtl/common/bnv_ram_1r1w.sv
rtl/regs/bnv_regs.sv
rtl/arb/bnv_sq_arb.sv
rtl/cmd/bnv_cmd_table.sv
rtl/walk/bnv_walker.sv
rtl/dma/bnv_host_dma.sv
rtl/buf/bnv_data_buf.sv
rtl/sched/bnv_be_sched.sv
rtl/trk/bnv_alloc_tracker.sv
rtl/cpl/bnv_cpl_engine.sv
rtl/exc/bnv_exc.sv
rtl/top/bnv_top.sv
