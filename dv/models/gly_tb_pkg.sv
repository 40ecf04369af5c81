// int indices and class fields read through handles are reported as unused bits
/* verilator lint_off UNUSEDSIGNAL */

package gly_tb_pkg;

  import gly_pkg::*;

  // model array bounds
  localparam int CHAN_RANKS = 4;
  localparam int CHAN_LANES = 160;
  localparam int CHAN_GROUPS = 20;
  localparam int CHAN_BANKS = 32;

  // dram mode registers
  localparam int MR_LEVELING = 2;
  localparam int MR_PAT_MODE = 25;
  localparam int MR_PAT_SEED0 = 26;
  localparam int MR_PAT_SEED1 = 27;
  localparam int MR_PAT_INVERT = 28;
  localparam int MR_PAT_SELECT = 30;
  localparam int MR_PAT_READ = 31;
  localparam int MR_OSC_RUN = 45;
  localparam int MR_OSC_LSB = 46;
  localparam int MR_OSC_MSB = 47;

  localparam logic [7:0] LEVELING_ON = 8'h02;
  localparam logic [7:0] LEVELING_INTERNAL = 8'h80;
  localparam logic [7:0] LEVELING_COARSE = LEVELING_ON | LEVELING_INTERNAL;
  localparam logic [7:0] LEVELING_FINE = LEVELING_ON;

  typedef enum int {
    LEVEL_OFF = 0,
    LEVEL_COARSE = 1,
    LEVEL_FINE = 2
  } level_mode_e;

  // command as seen by the dram, with its acceptance clock
  typedef struct packed {
    logic valid;
    logic injected;
    cmd_type_e kind;
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [MRA_W-1:0] mr_addr;
    logic [MRD_W-1:0] mr_data;
    logic [63:0] cycle;
  } gly_mem_cmd_t;

  typedef struct {
    int start;
    int count;
  } gly_range_t;

  typedef step_type_e gly_step_list_t[$];

  function automatic real real_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic bit is_precharge_all(gly_mem_cmd_t cmd);
    return cmd.kind == CMD_PRE && cmd.bank == 5'd31 && cmd.col[10];
  endfunction

  // xorshift64*, used instead of randomize() for speed and repeatability
  class gly_rng;
    local bit [63:0] state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      bit [31:0] span;
      if (high <= low) return low;
      span = 32'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * (real'(next()) / 4294967296.0);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  class gly_chan;
    int ranks;
    int groups;
    int group_bits;
    int lanes;
    int fine_w;
    int unit;
    int centre;
    int code_max;
    int unsigned seed;
    gly_rng rng;

    // read side, fine steps
    int rd_skew[CHAN_RANKS][CHAN_LANES];
    real rd_width_max[CHAN_RANKS][CHAN_LANES];
    int rd_vref_best[CHAN_RANKS][CHAN_LANES];
    real vref_curve;
    real rd_width_at[CHAN_RANKS][CHAN_LANES][int];

    // write side, fine steps
    int wr_skew[CHAN_RANKS][CHAN_LANES];
    real wr_width[CHAN_RANKS][CHAN_LANES];
    int flyby[CHAN_RANKS][CHAN_GROUPS];

    // Step of a group's write timing that its DQS oscillator also sees, as a
    // local temperature change would give.
    int wr_shift[CHAN_RANKS][CHAN_GROUPS];

    bit dead[CHAN_RANKS][CHAN_LANES];
    int jitter;

    // Data-lane jitter is drawn in 1/64 of a fine step, as a real channel's is
    // continuous. Whole-step draws hide a centre's place between two codes from
    // the edge votes, and stay available for the test that shows it.
    bit integer_jitter;

    // drift in fine steps per clock
    real drift_rd;
    real drift_wr;
    real drift_base_rd;
    real drift_base_wr;
    longint unsigned drift_start;
    longint unsigned drift_stop;

    // dqs, preamble and gate
    int latency[CHAN_RANKS];
    int dqs_offset[CHAN_RANKS][CHAN_GROUPS];
    int pre_beats;
    bit [15:0] pre_pattern;
    bit glitch[CHAN_RANKS][CHAN_GROUPS];
    bit seamless_dqs;
    int glitch_offset;
    int glitch_width;

    // one-UI glitch before some bursts only, off at 0 percent
    // Every group burst draws whether it has the glitch and its lead in UI
    // before the preamble's first beat. The slice model keeps the counters.
    int burst_glitch_percent;
    int burst_glitch_lead_min;
    int burst_glitch_lead_max;
    longint unsigned burst_glitch_draws;
    longint unsigned burst_glitch_count;

    // jitter of every rd_dqs sample on its own, on top of the burst's jitter
    real dqs_jitter;

    // leveling feedback and oscillator
    int fb_delay;
    int fb_noise;
    int fb_stuck[CHAN_RANKS][CHAN_GROUPS];
    int osc_base[CHAN_RANKS][CHAN_GROUPS];
    real osc_per_step;

    // one latched count replaced by a bad value, rank -1 for none, group -1 for every group
    int osc_fault_rank;
    int osc_fault_group;
    int osc_fault_count;
    longint unsigned osc_fault_cycle;

    bit strict_rows;

    function new(int unsigned channel_seed, int rank_count, int group_count, int bits_per_group,
                 int fine_bits);
      seed = channel_seed;
      ranks = rank_count;
      groups = group_count;
      group_bits = bits_per_group;
      lanes = group_count * bits_per_group;
      fine_w = fine_bits;
      unit = 1 << fine_w;
      centre = 2 * unit;
      code_max = 4 * unit - 1;
      rng = new(longint'(channel_seed) * 7 + 3);

      vref_curve = 0.04;
      jitter = 0;
      integer_jitter = 0;
      drift_rd = 0.0;
      drift_wr = 0.0;
      drift_base_rd = 0.0;
      drift_base_wr = 0.0;
      drift_start = 0;
      drift_stop = '1;
      pre_beats = 4;
      pre_pattern = 16'b0100;
      glitch_offset = 3;
      glitch_width = unit / 2;
      burst_glitch_percent = 0;
      burst_glitch_lead_min = 1;
      burst_glitch_lead_max = 2;
      burst_glitch_draws = 0;
      burst_glitch_count = 0;
      seamless_dqs = 1;
      dqs_jitter = 0.0;
      fb_delay = 8;
      fb_noise = 2;
      osc_per_step = 4.0;
      osc_fault_rank = -1;
      osc_fault_group = 0;
      osc_fault_count = 0;
      osc_fault_cycle = 0;
      strict_rows = 0;

      for (int r = 0; r < CHAN_RANKS; r++) begin
        latency[r] = 0;
        for (int l = 0; l < CHAN_LANES; l++) begin
          rd_skew[r][l] = 0;
          wr_skew[r][l] = 0;
          rd_width_max[r][l] = 0.5 * unit;
          wr_width[r][l] = 0.5 * unit;
          rd_vref_best[r][l] = 64;
          dead[r][l] = 0;
        end
        for (int g = 0; g < CHAN_GROUPS; g++) begin
          flyby[r][g] = 0;
          wr_shift[r][g] = 0;
          dqs_offset[r][g] = unit / 2;
          glitch[r][g] = 0;
          fb_stuck[r][g] = -1;
          osc_base[r][g] = 2000;
        end
      end

      // ranks of one channel differ by a few beats
      latency[0] = rng.range(128, 320);
      for (int r = 1; r < ranks; r++) latency[r] = latency[0] + rng.range(0, 6);
    endfunction

    function real rd_width(int rank, int lane, int vref_code);
      real loss;
      real width;
      if (dead[rank][lane]) return 0.0;
      if (rd_width_at[rank][lane].exists(vref_code)) return rd_width_at[rank][lane][vref_code];
      loss  = vref_curve * real'((vref_code - rd_vref_best[rank][lane]) ** 2);
      width = rd_width_max[rank][lane] - loss;
      return (width > 0.0) ? width : 0.0;
    endfunction

    function real wr_eye_width(int rank, int lane);
      return dead[rank][lane] ? 0.0 : wr_width[rank][lane];
    endfunction

    function longint unsigned drift_clocks(longint unsigned at_cycle);
      if (at_cycle > drift_stop) at_cycle = drift_stop;
      return (at_cycle > drift_start) ? at_cycle - drift_start : 0;
    endfunction

    function real rd_drift(longint unsigned at_cycle);
      return drift_base_rd + drift_rd * real'(drift_clocks(at_cycle));
    endfunction

    function real wr_drift(longint unsigned at_cycle);
      return drift_base_wr + drift_wr * real'(drift_clocks(at_cycle));
    endfunction

    function real true_rd_centre(int rank, int lane, longint unsigned at_cycle);
      return real'(centre + rd_skew[rank][lane]) + rd_drift(at_cycle);
    endfunction

    function real true_wr_centre(int rank, int lane, longint unsigned at_cycle);
      return real'(centre + wr_skew[rank][lane] + wr_shift[rank][lane/group_bits]) +
          wr_drift(at_cycle);
    endfunction

    function int leveled_wdqs(int rank, int group);
      return unit / 2 + flyby[rank][group];
    endfunction

    function int first_rise();
      for (int i = 0; i < pre_beats; i++) if (pre_pattern[i]) return i;
      return pre_beats;
    endfunction

    // receive-enable code of a gate placed fraction steps before the preamble's rising edge
    function int gate_code(int rank, int group, int fraction);
      return (latency[rank] - pre_beats + first_rise()) * unit + dqs_offset[rank][group] - fraction;
    endfunction

    function bit [31:0] gate_pattern(int length);
      bit [31:0] pattern;
      pattern = '0;
      for (int i = 0; i < length && i < 32; i++) begin
        if (i < pre_beats) pattern[i] = pre_pattern[i];
        else if (i < pre_beats + 16) pattern[i] = ((i - pre_beats) % 2) == 0;
      end
      return pattern;
    endfunction

    function int osc_count(int rank, int group, longint unsigned at_cycle);
      int count;
      count = osc_base[rank][group] +
          $rtoi($floor(osc_per_step * (wr_drift(at_cycle) + real'(wr_shift[rank][group])) + 0.5));
      if (count < 0) count = 0;
      if (count > 65535) count = 65535;
      return count;
    endfunction

    function int skew_limit(real max_skew_ui, real width, bit upper);
      int limit;
      int margin;
      limit  = $rtoi(max_skew_ui * unit);
      margin = $rtoi($ceil(width / 2.0)) + jitter + 2;
      if (upper) return (centre + limit > code_max - margin) ? code_max - margin - centre : limit;
      return (centre - limit < margin) ? centre - margin : limit;
    endfunction

    function void randomize_target(real max_lane_skew_ui, real max_group_skew_ui, real eye_min_ui,
                                   real eye_max_ui, int jitter_steps);
      int best;
      int low;
      int high;
      jitter = jitter_steps;
      latency[0] = rng.range(128, 320);
      for (int r = 1; r < ranks; r++) latency[r] = latency[0] + rng.range(0, 6);

      for (int r = 0; r < ranks; r++) begin
        for (int g = 0; g < groups; g++) begin
          flyby[r][g] = rng.range(0, $rtoi(max_group_skew_ui * unit));
          dqs_offset[r][g] = rng.range(0, unit - 1);
          glitch[r][g] = 0;
          osc_base[r][g] = rng.range(1500, 2500);
          best = rng.range(56, 72);

          for (int b = 0; b < group_bits; b++) begin
            int lane;
            lane = g * group_bits + b;
            dead[r][lane] = 0;
            rd_vref_best[r][lane] = best + rng.range(-2, 2);
            rd_width_max[r][lane] = rng.uniform(eye_min_ui, eye_max_ui) * unit;
            wr_width[r][lane] = rng.uniform(eye_min_ui, eye_max_ui) * unit;
            low = skew_limit(max_lane_skew_ui, rd_width_max[r][lane], 0);
            high = skew_limit(max_lane_skew_ui, rd_width_max[r][lane], 1);
            rd_skew[r][lane] = rng.range(-low, high);
            low = skew_limit(max_lane_skew_ui, wr_width[r][lane], 0);
            high = skew_limit(max_lane_skew_ui, wr_width[r][lane], 1);
            wr_skew[r][lane] = rng.range(-low, high);
          end
        end
      end
    endfunction
  endclass

  class gly_ctrl_cfg;
    gly_rng rng;

    int ready_pct;
    bit refresh_en;
    int refresh_period;
    int refresh_length;
    int act_to_rd;
    int pre_to_act;
    int rank_gap;
    int grant_delay_min;
    int grant_delay_max;
    int grant_period;
    int grant_lead;
    int grant_grid;
    longint unsigned grant_origin;
    int grant_late;
    int early_close_pct;
    bit ack_drop;
    bit withhold_grant;
    longint stall_ready_after;
    int drain_tail;
    bit traffic_en;
    int traffic_pct;
    int own_bank;
    int own_bursts;
    int own_read_pct[CHAN_RANKS];

    // counters kept by the model
    longint unsigned injected;
    longint unsigned own_commands;
    int grants;
    int early_drops;
    int withdrawals;
    int refreshes;
    longint unsigned last_grant_cycle;
    logic [1:0] last_grant_type;

    function new(int unsigned seed);
      rng = new(longint'(seed) * 13 + 5);
      ready_pct = 100;
      refresh_en = 0;
      refresh_period = 1404;
      refresh_length = 106;
      act_to_rd = 6;
      pre_to_act = 6;
      rank_gap = 4;
      grant_delay_min = 0;
      grant_delay_max = 0;
      grant_period = 0;
      grant_lead = 0;
      grant_grid = 0;
      grant_origin = 0;
      grant_late = 0;
      early_close_pct = 0;
      ack_drop = 0;
      withhold_grant = 0;
      stall_ready_after = -1;
      drain_tail = 4;
      traffic_en = 0;
      traffic_pct = 25;
      own_bank = 30;
      own_bursts = 4;
      foreach (own_read_pct[r]) own_read_pct[r] = 50;
      injected = 0;
      own_commands = 0;
      grants = 0;
      early_drops = 0;
      withdrawals = 0;
      refreshes = 0;
      last_grant_cycle = 0;
      last_grant_type = '0;
    endfunction
  endclass

endpackage
