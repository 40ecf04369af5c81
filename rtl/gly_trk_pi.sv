module gly_trk_pi
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    parameter int VOTE_W = 14,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int CODE_W = COARSE_W + FINE_W,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2
) (
    input logic clk,
    input logic rst_n,

    // pass control
    input  logic             start,
    input  logic             init,
    input  logic             rate_clear,
    input  logic             rate_hold,
    input  logic             settle,
    input  logic             sum_clear,
    input  logic             check,
    input  logic             limit,
    input  logic [RANKS-1:0] rank_mask,
    input  logic             stop,
    input  logic [      3:0] kp_shift,
    input  logic [      3:0] kr_shift,
    input  logic [      3:0] votes,
    input  logic [      7:0] det_gain,
    input  logic [      7:0] dir_min,
    input  logic [      2:0] check_shift,
    input  logic [      7:0] bound,
    input  logic [     15:0] lead,
    input  logic [     15:0] elapsed,
    input  logic [     15:0] pass_time,
    output logic             busy,
    output logic             over,

    // votes and active codes
    output logic                                          take,
    output logic [    RANK_W-1:0]                         take_rank,
    output logic [           4:0]                         take_group,
    input  logic [GROUP_BITS-1:0][VOTE_W-1:0]             take_diff,
    input  logic [GROUP_BITS-1:0][VOTE_W-1:0]             take_total,
    input  logic [GROUP_BITS-1:0][      15:0]             take_half,
    input  logic [GROUP_BITS-1:0][CODE_W-1:0]             take_code,
    input  logic [     RANKS-1:0][ LANES-1:0]             failed,

    // group writes
    output logic                             out_valid,
    output logic [    RANK_W-1:0]            out_rank,
    output logic [           4:0]            out_group,
    output logic [GROUP_BITS-1:0][SHW_W-1:0] out_value,
    output logic                             out_limit,
    input  logic                             out_pop
);

  // fixed point, phase in 2^-16 and rate in 2^-24 fine step per clock
  localparam int FRAC_W = 16;
  localparam int RATE_FRAC_W = 8;
  localparam int PHASE_W = CODE_W + 2 + FRAC_W;
  localparam int RATE_W = 20;
  localparam int SUM_W = PHASE_W + 5;
  localparam int Z_W = SUM_W + 3;
  localparam int GAIN_W = VOTE_W + 9;
  localparam int MEAS_W = GAIN_W + 12;
  localparam int PROD_W = RATE_W + 17;
  localparam int COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int GSUM_W = SUM_W + COUNT_W;
  localparam int QUOT_W = GSUM_W + 9;
  localparam int STATE_W = PHASE_W + Z_W;
  localparam logic signed [SUM_W-1:0] PHASE_MAX = SUM_W'((1 << (PHASE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] PHASE_MIN = -PHASE_MAX;
  localparam logic signed [QUOT_W-1:0] RATE_MAX = QUOT_W'((1 << (RATE_W - 1)) - 1);
  localparam logic signed [QUOT_W-1:0] RATE_MIN = -RATE_MAX;
  localparam logic signed [SUM_W-1:0] TARGET_MAX = SUM_W'((1 << (SHW_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] TARGET_MIN = -SUM_W'(1 << (SHW_W - 1));
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << (FRAC_W - 1));
  localparam logic signed [SUM_W-1:0] ALMOST_ONE = SUM_W'((1 << FRAC_W) - 1);
  // two fine steps in units of DET_GAIN
  localparam logic [7:0] SETTLE_REACH = 8'd32;

  // state memory, even and odd lanes in two banks
  localparam int SLOTS = RANKS * LANES;
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int BANK_DEPTH = SLOTS / 2;
  localparam int BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int LANE_IDX_W = (GROUP_BITS > 1) ? $clog2(GROUP_BITS) : 1;

  localparam int FIFO_DEPTH = 4;
  localparam int RESERVE_W = $clog2(FIFO_DEPTH + 1);
  localparam int ENTRY_W = 1 + RANK_W + 5 + GROUP_BITS * SHW_W;

  typedef struct packed {
    logic                  last;
    logic                  write;
    logic                  bank;
    logic [BANK_AW-1:0]    addr;
    logic [RANK_W-1:0]     rank;
    logic [4:0]            group;
    logic [LANE_IDX_W-1:0] lane;
  } meta_t;

  typedef logic [GROUP_BITS-1:0][PHASE_W-1:0] phases_t;

  // reciprocal of the number of full lanes, eight fraction bits
  function automatic logic [8:0] reciprocal(logic [COUNT_W-1:0] count);
    case (int'(count))
      1: return 9'd256;
      2: return 9'd128;
      3: return 9'd85;
      4: return 9'd64;
      5: return 9'd51;
      6: return 9'd43;
      7: return 9'd37;
      8: return 9'd32;
      default: return 9'd0;
    endcase
  endfunction

  // pass position
  logic issuing;
  logic mode_init;
  logic mode_hold;
  logic mode_settle;
  logic mode_sum_clear;
  logic mode_check;
  logic mode_limit;
  logic even;
  logic [RANK_W-1:0] rank;
  logic [4:0] group;
  logic [LANE_IDX_W-1:0] lane;
  logic [INDEX_W-1:0] index;
  logic [RESERVE_W-1:0] reserved;
  logic writes;
  logic rank_enabled;
  logic group_go;
  logic issue;
  logic last_group;
  meta_t issue_meta;

  // group registers
  logic [GROUP_BITS-1:0] failed_q;
  logic [RANKS-1:0][GROUPS-1:0][RATE_W-1:0] rates;
  logic [VOTE_W-1:0] full_votes;
  logic signed [SUM_W-1:0] bound_sum;

  // memory
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][BANK_AW-1:0] bank_addr;
  logic [STATE_W-1:0] write_state;
  logic [1:0][STATE_W-1:0] bank_rdata;

  // lane stages
  logic s1_valid;
  meta_t s1_meta;
  logic s2_valid;
  meta_t s2_meta;
  logic signed [PHASE_W-1:0] s2_phase;
  logic signed [Z_W-1:0] s2_sum;
  logic signed [RATE_W-1:0] s2_rate;
  logic signed [VOTE_W-1:0] s2_diff;
  logic [VOTE_W-1:0] s2_total;
  logic [VOTE_W-1:0] s2_magnitude;
  logic s2_full;
  logic signed [15:0] s2_age;
  logic [CODE_W-1:0] s2_code;

  logic s3_valid;
  meta_t s3_meta;
  logic signed [PHASE_W-1:0] s3_phase;
  logic signed [Z_W-1:0] s3_sum;
  logic signed [PROD_W-1:0] s3_advance;
  logic signed [PROD_W-1:0] s3_aged;
  logic signed [GAIN_W-1:0] s3_scaled;
  logic [VOTE_W+2:0] s3_size;
  logic [VOTE_W+2:0] s3_seven;
  logic signed [SUM_W-1:0] s3_reach;
  logic signed [SUM_W-1:0] s3_origin;
  logic signed [SUM_W-1:0] s3_base;
  logic s3_full;
  logic s3_high;
  logic s3_low;
  logic [CODE_W-1:0] s3_code;

  logic s4_valid;
  meta_t s4_meta;
  logic signed [SUM_W-1:0] s4_predicted;
  logic signed [SUM_W-1:0] s4_measured;
  logic signed [Z_W-1:0] s4_sum;
  logic s4_full;
  logic s4_high;
  logic s4_low;
  logic signed [SUM_W-1:0] s4_innovation;
  logic [CODE_W-1:0] s4_code;

  logic s5_valid;
  meta_t s5_meta;
  logic signed [SUM_W-1:0] s5_predicted;
  logic signed [SUM_W-1:0] s5_innovation;
  logic signed [Z_W-1:0] s5_sum;
  logic s5_full;
  logic [CODE_W-1:0] s5_code;
  logic signed [SUM_W-1:0] s5_phase_sum;
  logic signed [PHASE_W-1:0] s5_phase_new;
  logic signed [Z_W-1:0] s5_sum_new;
  logic signed [Z_W-1:0] s5_size;
  logic s5_over;

  // group accumulation
  logic signed [GSUM_W-1:0] acc_sum;
  logic [COUNT_W-1:0] acc_count;
  phases_t acc_phases;
  logic signed [GSUM_W-1:0] group_sum;
  logic [COUNT_W-1:0] group_count;
  phases_t group_phases;

  // group stages
  logic g1_valid;
  meta_t g1_meta;
  logic signed [GSUM_W-1:0] g1_sum;
  logic [COUNT_W-1:0] g1_count;
  phases_t g1_phases;
  logic signed [RATE_W-1:0] g1_rate;

  logic g2_valid;
  meta_t g2_meta;
  logic signed [QUOT_W-1:0] g2_step;
  logic g2_counted;
  phases_t g2_phases;
  logic signed [RATE_W-1:0] g2_rate;
  logic signed [QUOT_W-1:0] g2_rate_sum;
  logic signed [RATE_W-1:0] g2_rate_new;

  logic g3_valid;
  meta_t g3_meta;
  phases_t g3_phases;
  logic signed [RATE_W-1:0] g3_rate;

  logic g4_valid;
  meta_t g4_meta;
  phases_t g4_phases;
  logic signed [PROD_W-1:0] g4_lead;
  logic signed [SUM_W-1:0] g4_forward;
  logic signed [SUM_W-1:0] g4_threshold;
  logic [GROUP_BITS-1:0][SHW_W-1:0] g4_targets;
  logic push;
  logic unused_bits;

  // output queue
  logic fifo_valid;
  logic [ENTRY_W-1:0] fifo_data;

  assign full_votes = VOTE_W'(1) << votes;
  assign bound_sum = (SUM_W'(bound) <<< 12) <<< check_shift;

  // pass sequencing
  always_comb begin
    rank_enabled = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (rank == RANK_W'(r)) rank_enabled = rank_mask[r];
    end
  end

  assign writes = !mode_init && rank_enabled;
  assign group_go = issuing && (lane == '0) && even && !stop &&
      (!writes || (reserved < RESERVE_W'(FIFO_DEPTH)));
  assign issue = group_go || (issuing && (lane != '0));
  assign last_group = (group == 5'(GROUPS - 1)) && (rank == RANK_W'(RANKS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      mode_init <= 1'b0;
      mode_hold <= 1'b0;
      mode_settle <= 1'b0;
      mode_sum_clear <= 1'b0;
      mode_check <= 1'b0;
      mode_limit <= 1'b0;
      even <= 1'b0;
      rank <= '0;
      group <= '0;
      lane <= '0;
      index <= '0;
    end else begin
      even <= !even;

      if (start && !issuing) begin
        even <= 1'b1;
        issuing <= 1'b1;
        mode_init <= init;
        mode_hold <= rate_hold;
        mode_settle <= settle;
        mode_sum_clear <= sum_clear;
        mode_check <= check;
        mode_limit <= limit;
        rank <= '0;
        group <= '0;
        lane <= '0;
        index <= '0;
      end else if (issuing && (lane == '0) && stop) begin
        issuing <= 1'b0;
      end else if (issue) begin
        index <= index + INDEX_W'(1);
        if (lane != LANE_IDX_W'(GROUP_BITS - 1)) begin
          lane <= lane + LANE_IDX_W'(1);
        end else begin
          lane <= '0;
          if (last_group) begin
            issuing <= 1'b0;
          end else if (group == 5'(GROUPS - 1)) begin
            group <= '0;
            rank  <= rank + RANK_W'(1);
          end else begin
            group <= group + 5'(1);
          end
        end
      end
    end
  end

  // queue space is reserved when a group starts, so the pipeline never stalls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      unique case ({
        group_go && writes, out_pop
      })
        2'b10:   reserved <= reserved + RESERVE_W'(1);
        2'b01:   reserved <= reserved - RESERVE_W'(1);
        default: ;
      endcase
    end
  end

  assign issue_meta = '{
          last: lane == LANE_IDX_W'(GROUP_BITS - 1),
          write: writes,
          bank: index[0],
          addr: BANK_AW'(index >> 1),
          rank: rank,
          group: group,
          lane: lane
      };

  // group fetch
  assign take = group_go;
  assign take_rank = rank;
  assign take_group = group;

  always_ff @(posedge clk) begin
    if (group_go) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if ((rank == RANK_W'(r)) && (group == 5'(g))) begin
            failed_q <= failed[r][g*GROUP_BITS+:GROUP_BITS];
          end
        end
      end
    end
  end

  // Groups start an even number of cycles into the pass and lanes alternate
  // banks, so the write of a lane five cycles after its read always meets
  // the other bank.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      bank_we[k]   = s5_valid && (s5_meta.bank == 1'(k));
      bank_en[k]   = bank_we[k] || (issue && (index[0] == 1'(k)));
      bank_addr[k] = bank_we[k] ? s5_meta.addr : issue_meta.addr;
    end
  end

  assign write_state = {s5_phase_new, s5_sum_new};

  for (genvar k = 0; k < 2; k++) begin : g_bank
    gly_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(STATE_W)
    ) u_state (
        .clk(clk),
        .en(bank_en[k]),
        .we(bank_we[k]),
        .addr(bank_addr[k]),
        .wdata(write_state),
        .rdata(bank_rdata[k])
    );
  end

  // state, rate and votes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) s1_meta <= issue_meta;
    if (s1_valid) begin
      s2_meta <= s1_meta;
      {s2_phase, s2_sum} <= bank_rdata[s1_meta.bank];
      s2_rate <= '0;
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if ((s1_meta.rank == RANK_W'(r)) && (s1_meta.group == 5'(g))) s2_rate <= rates[r][g];
        end
      end
      s2_diff <= $signed(take_diff[s1_meta.lane]);
      s2_total <= take_total[s1_meta.lane];
      // a lane that failed training takes no part
      s2_full <= (take_total[s1_meta.lane] >= full_votes) && !failed_q[s1_meta.lane];
      s2_age <= $signed(pass_time - take_half[s1_meta.lane]);
      s2_code <= take_code[s1_meta.lane];
    end
  end

  // saturated collections, seven eighths or more of the votes on one side
  assign s2_magnitude = s2_diff[VOTE_W-1] ? -s2_diff : s2_diff;
  assign s3_size = (VOTE_W + 3)'(s2_magnitude) << 3;
  assign s3_seven = ((VOTE_W + 3)'(s2_total) << 3) - (VOTE_W + 3)'(s2_total);

  // A saturated collection of a settle pass puts the centre at least two
  // steps from its code, the drift of a round on the grant grid. A detector
  // of a smaller range could not follow that drift while the rate is learned.
  assign s3_reach = (det_gain < SETTLE_REACH) ? SUM_W'(SETTLE_REACH - det_gain) <<< 12 : '0;

  always_comb begin
    s3_origin = SUM_W'(s2_code) <<< FRAC_W;
    if (mode_settle && (s3_size >= s3_seven)) begin
      if (s2_diff[VOTE_W-1]) s3_origin = s3_origin - s3_reach;
      else s3_origin = s3_origin + s3_reach;
    end
  end

  // rate advance, age of the votes and detector scale
  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_meta <= s2_meta;
      s3_phase <= s2_phase;
      s3_sum <= s2_sum;
      s3_advance <= PROD_W'(s2_rate) * $signed({1'b0, elapsed});
      s3_aged <= PROD_W'(s2_rate) * PROD_W'(s2_age);
      s3_scaled <= GAIN_W'(s2_diff) * $signed({1'b0, det_gain});
      s3_full <= s2_full && !mode_init;
      s3_high <= (s3_size >= s3_seven) && !s2_diff[VOTE_W-1];
      s3_low <= (s3_size >= s3_seven) && s2_diff[VOTE_W-1];
      s3_base <= s3_origin;
      s3_code <= s2_code;
    end
  end

  // prediction, and the measurement taken back to the middle of its votes
  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_meta <= s3_meta;
      s4_predicted <= SUM_W'(s3_phase) + SUM_W'(s3_advance >>> RATE_FRAC_W);
      s4_measured <= s3_base + SUM_W'((MEAS_W'(s3_scaled) <<< 12) >>> votes) +
          SUM_W'(s3_aged >>> RATE_FRAC_W);
      s4_sum <= s3_sum;
      s4_full <= s3_full;
      s4_high <= s3_high;
      s4_low <= s3_low;
      s4_code <= s3_code;
    end
  end

  // A saturated collection only bounds the centre from one side, so its
  // innovation is dropped when it points back from that bound. Otherwise a
  // code led past the detector's range reads as a centre ahead of the phase
  // and winds the rate up.
  always_comb begin
    s4_innovation = s4_measured - s4_predicted;
    if (!s4_full) s4_innovation = '0;
    else if (s4_high && s4_innovation[SUM_W-1]) s4_innovation = '0;
    else if (s4_low && !s4_innovation[SUM_W-1]) s4_innovation = '0;
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_meta <= s4_meta;
      s5_predicted <= s4_predicted;
      s5_innovation <= s4_innovation;
      s5_sum <= s4_sum;
      s5_full <= s4_full;
      s5_code <= s4_code;
    end
  end

  // phase update, and the innovation sum of the settle check
  always_comb begin
    s5_phase_sum = s5_predicted + (s5_innovation >>> kp_shift);

    if (s5_phase_sum > PHASE_MAX) s5_phase_new = PHASE_W'(PHASE_MAX);
    else if (s5_phase_sum < PHASE_MIN) s5_phase_new = PHASE_W'(PHASE_MIN);
    else s5_phase_new = PHASE_W'(s5_phase_sum);

    if (!mode_settle) s5_sum_new = s5_sum;
    else if (mode_sum_clear) s5_sum_new = Z_W'(s5_innovation);
    else s5_sum_new = s5_sum + Z_W'(s5_innovation);

    // Every initialisation starts the phase at the active code, a restart
    // too. A phase carried over a stop by the kept rate would stand for drift
    // that need not have happened while the loop was blind.
    if (mode_init) begin
      s5_phase_new = PHASE_W'(s5_code) <<< FRAC_W;
      s5_sum_new = '0;
    end

    s5_size = s5_sum_new[Z_W-1] ? -s5_sum_new : s5_sum_new;
    s5_over = mode_check && s5_meta.write && (s5_size > Z_W'(bound_sum));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over <= 1'b0;
    end else if (start && !issuing) begin
      over <= 1'b0;
    end else if (s5_valid && s5_over) begin
      over <= 1'b1;
    end
  end

  // innovations and phases of the group's lanes
  always_comb begin
    group_sum = acc_sum;
    group_count = acc_count;
    group_phases = acc_phases;
    if (s5_meta.lane == '0) begin
      group_sum   = '0;
      group_count = '0;
    end
    if (s5_full) begin
      group_sum   = group_sum + GSUM_W'(s5_innovation);
      group_count = group_count + COUNT_W'(1);
    end
    group_phases[s5_meta.lane] = s5_phase_new;
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      acc_sum <= group_sum;
      acc_count <= group_count;
      acc_phases <= group_phases;
    end
  end

  // group rate from the mean innovation of its full lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
      g3_valid <= 1'b0;
      g4_valid <= 1'b0;
    end else begin
      g1_valid <= s5_valid && s5_meta.last;
      g2_valid <= g1_valid;
      g3_valid <= g2_valid;
      g4_valid <= g3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid && s5_meta.last) begin
      g1_meta <= s5_meta;
      g1_sum <= group_sum;
      g1_count <= group_count;
      g1_phases <= group_phases;
      g1_rate <= '0;
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if ((s5_meta.rank == RANK_W'(r)) && (s5_meta.group == 5'(g))) g1_rate <= rates[r][g];
        end
      end
    end
    if (g1_valid) begin
      g2_meta <= g1_meta;
      g2_step <= QUOT_W'(g1_sum) * $signed({1'b0, reciprocal(g1_count)});
      g2_counted <= (g1_count != '0) && !mode_hold;
      g2_phases <= g1_phases;
      g2_rate <= g1_rate;
    end
  end

  always_comb begin
    g2_rate_sum = QUOT_W'(g2_rate) + (g2_step >>> ({1'b0, kr_shift} + 5'd8));
    if (!g2_counted) g2_rate_new = g2_rate;
    else if (g2_rate_sum > RATE_MAX) g2_rate_new = RATE_W'(RATE_MAX);
    else if (g2_rate_sum < RATE_MIN) g2_rate_new = RATE_W'(RATE_MIN);
    else g2_rate_new = RATE_W'(g2_rate_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rates <= '0;
    end else if (rate_clear) begin
      rates <= '0;
    end else if (g2_valid) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if ((g2_meta.rank == RANK_W'(r)) && (g2_meta.group == 5'(g))) rates[r][g] <= g2_rate_new;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (g2_valid) begin
      g3_meta <= g2_meta;
      g3_phases <= g2_phases;
      g3_rate <= g2_rate_new;
    end
    if (g3_valid) begin
      g4_meta <= g3_meta;
      g4_phases <= g3_phases;
      g4_lead <= PROD_W'(g3_rate) * $signed({1'b0, lead});
    end
  end

  // targets, rounded toward the rate once its lead is clear
  always_comb begin
    g4_forward = SUM_W'(g4_lead >>> RATE_FRAC_W);
    g4_threshold = SUM_W'(dir_min) <<< 12;
    for (int i = 0; i < GROUP_BITS; i++) begin
      logic signed [SUM_W-1:0] value;
      logic signed [SUM_W-1:0] rounded;
      value = SUM_W'($signed(g4_phases[i])) + g4_forward;
      if ((dir_min != '0) && (g4_forward >= g4_threshold)) rounded = (value + ALMOST_ONE) >>> FRAC_W;
      else if ((dir_min != '0) && (g4_forward <= -g4_threshold)) rounded = value >>> FRAC_W;
      else rounded = (value + HALF) >>> FRAC_W;
      if (rounded > TARGET_MAX) g4_targets[i] = SHW_W'(TARGET_MAX);
      else if (rounded < TARGET_MIN) g4_targets[i] = SHW_W'(TARGET_MIN);
      else g4_targets[i] = SHW_W'(rounded);
    end
  end

  assign push = g4_valid && g4_meta.write;

  gly_trk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({mode_limit, g4_meta.rank, g4_meta.group, g4_targets}),
      .pop(out_pop),
      .valid(fifo_valid),
      .data(fifo_data)
  );

  assign out_valid = fifo_valid;
  assign {out_limit, out_rank, out_group, out_value} = fifo_data;

  assign busy = issuing || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid || g1_valid ||
      g2_valid || g3_valid || g4_valid || (reserved != '0);

  assign unused_bits = ^{g4_meta.bank, g4_meta.addr, g4_meta.lane, g4_meta.last, g1_meta.last};

endmodule
