rtl/sched/bnv_be_sched.sv
