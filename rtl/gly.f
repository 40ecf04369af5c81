rtl/gly_pkg.sv
rtl/gly_cfg_if.sv
rtl/gly_evt_if.sv
rtl/gly_code_if.sv
rtl/gly_shw_if.sv
rtl/gly_win_if.sv
rtl/gly_job_if.sv
rtl/gly_ldg_if.sv
rtl/gly_cres_if.sv
rtl/gly_lat_if.sv
rtl/gly_step_if.sv
rtl/gly_trk_if.sv
rtl/gly_ram_sp.sv
rtl/gly_popcount16.sv
rtl/gly_regs_mem.sv
rtl/gly_regs_code.sv
rtl/gly_regs_cfg.sv
rtl/gly_regs.sv
rtl/gly_seq_timer.sv
rtl/gly_seq_lat.sv
rtl/gly_seq_evt.sv
rtl/gly_seq_run.sv
rtl/gly_seq_settle.sv
rtl/gly_seq.sv
rtl/gly_cmd_ledger.sv
rtl/gly_cmd_wdata.sv
rtl/gly_cmd_gen.sv
rtl/gly_cmd_issue.sv
rtl/gly_cmd.sv
rtl/gly_cmp_replay.sv
rtl/gly_cmp_lat.sv
rtl/gly_cmp.sv
rtl/gly_eye_lane.sv
rtl/gly_eye_vref.sv
rtl/gly_eye.sv
rtl/gly_lvl_edge.sv
rtl/gly_lvl_gate.sv
rtl/gly_lvl.sv
rtl/gly_trk_fifo.sv
rtl/gly_trk_vote.sv
rtl/gly_trk_pi.sv
rtl/gly_trk_osc.sv
rtl/gly_trk.sv
rtl/gly_upd_pick.sv
rtl/gly_upd.sv
rtl/gly_top.sv
