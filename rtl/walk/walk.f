rtl/walk/bnv_walker.sv
