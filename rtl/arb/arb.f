rtl/arb/bnv_rr_pick.sv
rtl/arb/bnv_sq_pick.sv
rtl/arb/bnv_fetch_ctl.sv
rtl/arb/bnv_fetch_track.sv
rtl/arb/bnv_fetch_ret.sv
rtl/arb/bnv_sq_arb.sv
