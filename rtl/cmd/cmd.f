rtl/cmd/bnv_tag_pool.sv
rtl/cmd/bnv_key_table.sv
rtl/cmd/bnv_ns_table.sv
rtl/cmd/bnv_validator.sv
rtl/cmd/bnv_cmd_cpl.sv
rtl/cmd/bnv_cmd_abort.sv
rtl/cmd/bnv_cmd_queue.sv
rtl/cmd/bnv_cmd_table.sv
