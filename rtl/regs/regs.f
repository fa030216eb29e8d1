rtl/regs/bnv_regs.sv
