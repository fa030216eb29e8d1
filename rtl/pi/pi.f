rtl/pi/bnv_pi_rd.sv
rtl/pi/bnv_pi_wr.sv
