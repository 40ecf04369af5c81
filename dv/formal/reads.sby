[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang gly_pkg.sv gly_cfg_if.sv gly_cres_if.sv gly_evt_if.sv gly_job_if.sv gly_ldg_if.sv gly_code_if.sv gly_lat_if.sv gly_popcount16.sv gly_cmd_ledger.sv gly_cmd_wdata.sv gly_cmd_gen.sv gly_cmd_issue.sv gly_cmd.sv gly_cmp_replay.sv gly_cmp_lat.sv gly_cmp.sv gly_fv_reads.sv --top gly_fv_reads
prep -top gly_fv_reads

[files]
../../rtl/gly_pkg.sv
../../rtl/gly_cfg_if.sv
../../rtl/gly_cres_if.sv
../../rtl/gly_evt_if.sv
../../rtl/gly_job_if.sv
../../rtl/gly_ldg_if.sv
../../rtl/gly_code_if.sv
../../rtl/gly_lat_if.sv
../../rtl/gly_popcount16.sv
../../rtl/gly_cmd_ledger.sv
../../rtl/gly_cmd_wdata.sv
../../rtl/gly_cmd_gen.sv
../../rtl/gly_cmd_issue.sv
../../rtl/gly_cmd.sv
../../rtl/gly_cmp_replay.sv
../../rtl/gly_cmp_lat.sv
../../rtl/gly_cmp.sv
gly_fv_reads.sv
