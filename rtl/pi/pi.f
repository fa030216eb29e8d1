rtl/pi/bnv_pi_crc16.sv
rtl/pi/bnv_pi_core.sv
rtl/pi/bnv_pi_rd.sv
rtl/pi/bnv_pi_wr.sv
