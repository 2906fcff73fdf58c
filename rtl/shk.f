shk_pkg.sv
shk_sync2.sv
shk_latch.sv
shk_clock_gate.sv
shk_latch_word.sv
shk_rf_1r1w.sv
shk_ram_1r1w.sv
shk_cfg_sib.sv
shk_cfg_seg.sv
shk_cfg_status.sv
shk_cfg.sv
shk_tap.sv
shk_auth_present.sv
shk_auth.sv
shk_pipe.sv
shk_node.sv
shk_mbc_arb.sv
shk_mbc_tag.sv
shk_mbc_encode.sv
shk_mbc_pause.sv
shk_mbc.sv
shk_col.sv
shk_bira_fifo.sv
shk_bira_candidate.sv
shk_bira_engine.sv
shk_bira.sv
shk_rep_walk.sv
shk_rep_otp.sv
shk_rep_parse.sv
shk_rep_prog.sv
shk_rep.sv
shk_ist_fifo.sv
shk_ist_fetch.sv
shk_ist_write.sv
shk_ist_diag.sv
shk_ist.sv
shk_regs.sv
shk_lbist.sv
shk_lbist_mux.sv
shk_fbm.sv
shk_sched.sv
shk_top.sv
