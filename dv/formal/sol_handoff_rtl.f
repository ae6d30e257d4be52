rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf_writer.sv
rtl/sol_sbuf_out.sv
rtl/sol_sbuf_ext.sv
rtl/sol_sbuf.sv
rtl/sol_itc_acq.sv
rtl/sol_itc_sums.sv
rtl/sol_itc_msg.sv
rtl/sol_itc_verdict.sv
rtl/sol_itc_pick.sv
rtl/sol_itc_engine.sv
rtl/sol_itc.sv
