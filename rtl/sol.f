rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_ram_sp.sv
rtl/sol_fe.sv
rtl/sol_itr_farrow.sv
rtl/sol_itr_resample.sv
rtl/sol_itr_angle.sv
rtl/sol_itr_acq.sv
rtl/sol_itr_lookahead.sv
rtl/sol_itr_detector.sv
rtl/sol_itr_trellis.sv
rtl/sol_itr.sv
rtl/sol_sync_ring.sv
rtl/sol_sync_reader.sv
rtl/sol_sync.sv
rtl/sol_eq2d.sv
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf_writer.sv
rtl/sol_sbuf_out.sv
rtl/sol_sbuf_ext.sv
rtl/sol_sbuf.sv
rtl/sol_iti_soft.sv
rtl/sol_iti_adapt.sv
rtl/sol_iti.sv
rtl/sol_row_bm.sv
rtl/sol_row_acs.sv
rtl/sol_row_combine.sv
rtl/sol_row_lane.sv
rtl/sol_row.sv
rtl/sol_col_level.sv
rtl/sol_col_lane.sv
rtl/sol_col.sv
rtl/sol_pass1d.sv
rtl/sol_itc_acq.sv
rtl/sol_itc_sums.sv
rtl/sol_itc_msg.sv
rtl/sol_itc_verdict.sv
rtl/sol_itc_pick.sv
rtl/sol_itc_engine.sv
rtl/sol_itc.sv
rtl/sol_fifo.sv
rtl/sol_llr.sv
rtl/sol_regs.sv
rtl/sol_top.sv
