[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang gly_pkg.sv gly_cfg_if.sv gly_evt_if.sv gly_code_if.sv gly_cres_if.sv gly_shw_if.sv gly_job_if.sv gly_lat_if.sv gly_step_if.sv gly_win_if.sv gly_trk_if.sv gly_seq_timer.sv gly_seq_lat.sv gly_seq_evt.sv gly_seq_run.sv gly_seq_settle.sv gly_seq.sv gly_upd_pick.sv gly_upd.sv gly_fv_progress.sv --top gly_fv_progress
prep -top gly_fv_progress

[files]
../../rtl/gly_pkg.sv
../../rtl/gly_cfg_if.sv
../../rtl/gly_evt_if.sv
../../rtl/gly_code_if.sv
../../rtl/gly_cres_if.sv
../../rtl/gly_shw_if.sv
../../rtl/gly_job_if.sv
../../rtl/gly_lat_if.sv
../../rtl/gly_step_if.sv
../../rtl/gly_win_if.sv
../../rtl/gly_trk_if.sv
../../rtl/gly_seq_timer.sv
../../rtl/gly_seq_lat.sv
../../rtl/gly_seq_evt.sv
../../rtl/gly_seq_run.sv
../../rtl/gly_seq_settle.sv
../../rtl/gly_seq.sv
../../rtl/gly_upd_pick.sv
../../rtl/gly_upd.sv
gly_fv_progress.sv
