rtl/trk/bnv_alloc_tracker.sv
