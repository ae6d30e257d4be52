rtl/sol_pkg.sv
dv/unit/sol_tb_random_pkg.sv
rtl/sol_fe.sv
rtl/sol_itr_farrow.sv
rtl/sol_itr_resample.sv
rtl/sol_itr_angle.sv
rtl/sol_itr_acq.sv
rtl/sol_itr_lookahead.sv
rtl/sol_itr_detector.sv
rtl/sol_itr_trellis.sv
rtl/sol_itr.sv
dv/unit/itr/sol_itr_tb.sv
