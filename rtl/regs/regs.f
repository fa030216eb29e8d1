rtl/regs/bnv_regs_bar0.sv
rtl/regs/bnv_ctrl_fsm.sv
rtl/regs/bnv_mailbox.sv
rtl/regs/bnv_regs_fw.sv
rtl/regs/bnv_regs.sv
