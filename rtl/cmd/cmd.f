rtl/cmd/bnv_cmd_table.sv
