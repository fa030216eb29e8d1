rtl/exc/bnv_exc.sv
