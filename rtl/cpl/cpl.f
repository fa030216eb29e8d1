rtl/cpl/bnv_cq_state.sv
rtl/cpl/bnv_cqe_build.sv
rtl/cpl/bnv_coalesce.sv
rtl/cpl/bnv_msix_table.sv
rtl/cpl/bnv_cpl_engine.sv
