rtl/buf/bnv_buf_alloc.sv
rtl/buf/bnv_buf_banks.sv
rtl/buf/bnv_data_buf.sv
