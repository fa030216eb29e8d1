rtl/trk/bnv_trk_pkg.sv
rtl/trk/bnv_trk_regs.sv
rtl/trk/bnv_trk_group.sv
rtl/trk/bnv_trk_table.sv
rtl/trk/bnv_trk_walker.sv
rtl/trk/bnv_trk_pipe.sv
rtl/trk/bnv_trk_breq.sv
rtl/trk/bnv_trk_dram.sv
rtl/trk/bnv_trk_park.sv
rtl/trk/bnv_trk_path.sv
rtl/trk/bnv_trk_probe.sv
rtl/trk/bnv_trk_hazard.sv
rtl/trk/bnv_trk_victim.sv
rtl/trk/bnv_trk_miss.sv
rtl/trk/bnv_trk_flush.sv
rtl/trk/bnv_trk_answer.sv
rtl/trk/bnv_trk_intake.sv
rtl/trk/bnv_trk_flight.sv
rtl/trk/bnv_trk_lines.sv
rtl/trk/bnv_trk_decide.sv
rtl/trk/bnv_trk_tags.sv
rtl/trk/bnv_trk_top.sv
rtl/trk/bnv_trk_fill.sv
rtl/trk/bnv_trk_queue.sv
rtl/trk/bnv_trk_cache.sv
rtl/trk/bnv_trk_dsm.sv
rtl/trk/bnv_trk_fmt.sv
rtl/trk/bnv_trk_out.sv
rtl/trk/bnv_alloc_tracker.sv
