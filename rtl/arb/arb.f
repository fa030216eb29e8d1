rtl/arb/bnv_sq_arb.sv
