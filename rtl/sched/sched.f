rtl/sched/bnv_sched_pkg.sv
rtl/sched/bnv_sched_pass_fifo.sv
rtl/sched/bnv_sched_ram_fifo.sv
rtl/sched/bnv_sched_cam.sv
rtl/sched/bnv_sched_slot_status.sv
rtl/sched/bnv_sched_count.sv
rtl/sched/bnv_sched_ctl.sv
rtl/sched/bnv_sched_lookahead.sv
rtl/sched/bnv_sched_trk.sv
rtl/sched/bnv_sched_rsp.sv
rtl/sched/bnv_be_rd_path.sv
rtl/sched/bnv_be_wr_path.sv
rtl/sched/bnv_be_sched.sv
