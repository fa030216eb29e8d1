rtl/pkg/bnv_pkg.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_ram_sp_model.sv
rtl/common/bnv_ram_sp.sv
rtl/common/bnv_ram_1r1w.sv
-f rtl/regs/regs.f
-f rtl/arb/arb.f
-f rtl/cmd/cmd.f
-f rtl/walk/walk.f
-f rtl/dma/dma.f
-f rtl/buf/buf.f
-f rtl/pi/pi.f
-f rtl/sched/sched.f
-f rtl/trk/trk.f
-f rtl/cpl/cpl.f
-f rtl/exc/exc.f
rtl/top/bnv_top.sv
