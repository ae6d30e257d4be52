sol_pkg.sv
sol_itc_pkg.sv
sol_ram_sp_free.sv
sol_sbuf_stream.sv
sol_sbuf_writer.sv
sol_sbuf_out.sv
sol_sbuf_ext.sv
sol_sbuf.sv
sol_itc_acq.sv
sol_itc_sums.sv
sol_itc_msg.sv
sol_itc_verdict.sv
sol_itc_pick.sv
sol_itc_engine.sv
sol_itc.sv
sol_handoff_formal.sv
