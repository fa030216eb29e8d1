rtl/buf/bnv_data_buf.sv
