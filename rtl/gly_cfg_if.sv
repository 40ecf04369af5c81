interface gly_cfg_if #(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6
);
  import gly_pkg::*;

  localparam int LANES = GROUPS * GROUP_BITS;

  // control
  logic start;
  logic abort;
  logic apply;
  logic trk_en;
  logic settle_en;
  logic [RANKS-1:0] rank_en;

  // traffic
  logic [N_W-1:0] n_reads;
  logic [PASS_W-1:0] passes;
  logic [THR_W-1:0] err_thresh;
  logic pat_rd_cmd;
  logic [MRA_W-1:0] pat_mra;
  logic [LAT_W-1:0] lat_lo;
  logic [LAT_W-1:0] lat_hi;
  logic [31:0] step_timeout;
  logic [15:0] cleanup_timeout;
  logic [9:0] win_len;
  logic [VPT_W-1:0] vref_nominal;
  logic [VPT_W:0] vref_count;
  logic [VREF_POINTS-1:0][VREF_W-1:0] vref_list;
  logic [7:0] rdpat_seed0;
  logic [7:0] rdpat_seed1;
  logic [ROW_W-1:0] train_row;
  logic [BANK_W-1:0] train_bank;
  logic [COL_W-1:0] train_col;
  logic [RANKS-1:0][LAT_W-1:0] latency;

  // lane patterns
  logic [LANES-1:0][14:0] prbs_seed;
  logic [LANES-1:0] wr_invert;
  logic [LANES-1:0] rd_lfsr_sel;
  logic [LANES-1:0] rd_invert;

  // program and command table
  prog_entry_t [PROG_ENTRIES-1:0] prog;
  tbl_entry_t [TBL_ENTRIES-1:0] tbl;

  // leveling and gate
  logic [5:0] lvl_fb_delay;
  logic [3:0] lvl_strobes;
  logic [3:0] lvl_stable;
  logic [3:0] gate_reads;
  logic [5:0] gate_pat_len;
  logic [3:0] gate_pre_beats;
  logic [7:0] gate_fraction;
  logic [31:0] gate_pattern;
  logic [3:0] gate_gap;

  // tracking and settle
  logic [3:0] trk_kp_shift;
  logic [3:0] trk_ki_shift;
  logic [15:0] trk_interval;
  logic [15:0] trk_osc_period;
  logic [15:0] trk_osc_wait;
  logic [15:0] trk_wr_gain;
  logic [TBL_IDX_W-1:0] trk_osc_start_idx;
  logic [TBL_IDX_W:0] trk_osc_start_cnt;
  logic [TBL_IDX_W-1:0] trk_osc_read_idx;
  logic [TBL_IDX_W:0] trk_osc_read_cnt;
  logic [15:0] trk_lead;
  logic [15:0] trk_osc_bound;
  logic [3:0] trk_votes;
  logic [3:0] trk_kr_shift;
  logic [7:0] trk_det_gain;
  logic [7:0] trk_dir_min;
  logic [7:0] settle_rounds;
  logic [2:0] settle_check;
  logic [7:0] settle_bound;
  logic [7:0] settle_reads;
  logic [3:0] settle_votes;

  modport regs(
      output start, abort, apply, trk_en, settle_en, rank_en,
      output n_reads, passes, err_thresh, pat_rd_cmd, pat_mra, lat_lo, lat_hi,
      output step_timeout, cleanup_timeout, win_len, vref_nominal, vref_count, vref_list,
      output rdpat_seed0, rdpat_seed1, train_row, train_bank, train_col, latency,
      output prbs_seed, wr_invert, rd_lfsr_sel, rd_invert, prog, tbl,
      output lvl_fb_delay, lvl_strobes, lvl_stable,
      output gate_reads, gate_pat_len, gate_pre_beats, gate_fraction, gate_pattern, gate_gap,
      output trk_kp_shift, trk_ki_shift, trk_interval, trk_osc_period, trk_osc_wait, trk_wr_gain,
      output trk_osc_start_idx, trk_osc_start_cnt, trk_osc_read_idx, trk_osc_read_cnt,
      output trk_lead, trk_osc_bound, trk_votes, trk_kr_shift, trk_det_gain, trk_dir_min,
      output settle_rounds, settle_check, settle_bound, settle_reads, settle_votes
  );

  modport unit(
      input start, abort, apply, trk_en, settle_en, rank_en,
      input n_reads, passes, err_thresh, pat_rd_cmd, pat_mra, lat_lo, lat_hi,
      input step_timeout, cleanup_timeout, win_len, vref_nominal, vref_count, vref_list,
      input rdpat_seed0, rdpat_seed1, train_row, train_bank, train_col, latency,
      input prbs_seed, wr_invert, rd_lfsr_sel, rd_invert, prog, tbl,
      input lvl_fb_delay, lvl_strobes, lvl_stable,
      input gate_reads, gate_pat_len, gate_pre_beats, gate_fraction, gate_pattern, gate_gap,
      input trk_kp_shift, trk_ki_shift, trk_interval, trk_osc_period, trk_osc_wait, trk_wr_gain,
      input trk_osc_start_idx, trk_osc_start_cnt, trk_osc_read_idx, trk_osc_read_cnt,
      input trk_lead, trk_osc_bound, trk_votes, trk_kr_shift, trk_det_gain, trk_dir_min,
      input settle_rounds, settle_check, settle_bound, settle_reads, settle_votes
  );

endinterface
