rtl/cpl/bnv_cpl_engine.sv
