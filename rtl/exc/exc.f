rtl/exc/bnv_exc_errlog.sv
rtl/exc/bnv_exc_wdog.sv
rtl/exc/bnv_exc.sv
