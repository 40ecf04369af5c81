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
    input  logic             settle,
    input  logic             handoff,
    input  logic [RANKS-1:0] rank_mask,
    input  logic             stop,
    input  logic             settle_reset,
    input  logic [      3:0] kp_shift,
    input  logic [      3:0] ki_shift,
    input  logic [     15:0] lead,
    input  logic [     15:0] elapsed,
    output logic             busy,
    output logic             travelled,

    // votes and active codes
    output logic                                          take,
    output logic [    RANK_W-1:0]                         take_rank,
    output logic [           4:0]                         take_group,
    input  logic [GROUP_BITS-1:0][VOTE_W-1:0]             take_diff,
    input  logic [GROUP_BITS-1:0][VOTE_W-1:0]             take_total,
    input  logic [     RANKS-1:0][ LANES-1:0][CODE_W-1:0] code_rd,

    // group writes
    output logic                             out_valid,
    output logic [    RANK_W-1:0]            out_rank,
    output logic [           4:0]            out_group,
    output logic [GROUP_BITS-1:0][SHW_W-1:0] out_value,
    input  logic                             out_pop
);

  // fixed point, phase in 2^-16 and rate in 2^-24 fine step per clock
  localparam int FRAC_W = 16;
  localparam int RATE_FRAC_W = 8;
  localparam int PHASE_W = CODE_W + 2 + FRAC_W;
  localparam int RATE_W = 20;
  localparam int TERM_W = VOTE_W + FRAC_W + 1;
  localparam int PROD_W = RATE_W + 17;
  localparam int SUM_W = ((PHASE_W > TERM_W) ? PHASE_W : TERM_W) + 3;
  localparam int STATE_W = PHASE_W + RATE_W + CODE_W;
  localparam logic signed [SUM_W-1:0] PHASE_MAX = SUM_W'((1 << (PHASE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] PHASE_MIN = -PHASE_MAX;
  localparam logic signed [SUM_W+RATE_FRAC_W-1:0] RATE_MAX =
      (SUM_W + RATE_FRAC_W)'((1 << (RATE_W - 1)) - 1);
  localparam logic signed [SUM_W+RATE_FRAC_W-1:0] RATE_MIN = -RATE_MAX;
  localparam logic signed [SUM_W-1:0] TARGET_MAX = SUM_W'((1 << (SHW_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] TARGET_MIN = -SUM_W'(1 << (SHW_W - 1));
  localparam int HALF = 1 << (FRAC_W - 1);
  localparam logic signed [TERM_W-1:0] VOTE_LIMIT = TERM_W'(2 << FRAC_W);

  // settle
  localparam int MIN_VOTES = 16;
  localparam logic [CODE_W-1:0] CODE_MAX = '1;

  // state memory, even and odd lanes in two banks
  localparam int SLOTS = RANKS * LANES;
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int BANK_DEPTH = SLOTS / 2;
  localparam int BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int LANE_IDX_W = (GROUP_BITS > 1) ? $clog2(GROUP_BITS) : 1;

  localparam int FIFO_DEPTH = 4;
  localparam int RESERVE_W = $clog2(FIFO_DEPTH + 1);
  localparam int ENTRY_W = RANK_W + 5 + GROUP_BITS * SHW_W;

  typedef struct packed {
    logic                  last;
    logic                  write;
    logic                  bank;
    logic [BANK_AW-1:0]    addr;
    logic [RANK_W-1:0]     rank;
    logic [4:0]            group;
    logic [LANE_IDX_W-1:0] lane;
  } meta_t;

  // pass position
  logic issuing;
  logic mode_init;
  logic mode_settle;
  logic mode_handoff;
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
  logic [GROUP_BITS-1:0][CODE_W-1:0] codes_q;

  // memory
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][BANK_AW-1:0] bank_addr;
  logic [STATE_W-1:0] write_state;
  logic [1:0][STATE_W-1:0] bank_rdata;

  // stage 1, state and votes
  logic s1_valid;
  meta_t s1_meta;
  logic s2_valid;
  meta_t s2_meta;
  logic signed [PHASE_W-1:0] s2_phase;
  logic signed [RATE_W-1:0] s2_rate;
  logic [CODE_W-1:0] s2_last;
  logic signed [VOTE_W-1:0] s2_err;
  logic [VOTE_W-1:0] s2_total;
  logic [CODE_W-1:0] s2_code;

  // stage 2, settle decision and products
  logic [VOTE_W-1:0] s2_size;
  logic s2_one_sided;
  logic s2_last_up;
  logic s2_last_down;
  logic s2_last_run;
  logic s2_early;
  logic s2_late;
  logic s2_up;
  logic s2_down;
  logic s2_travel;
  logic [RANKS-1:0][LANES-1:0] last_up;
  logic [RANKS-1:0][LANES-1:0] last_down;
  logic [RANKS-1:0][LANES-1:0] last_run;
  logic signed [TERM_W-1:0] s2_scaled;
  logic signed [TERM_W-1:0] s2_vote;

  logic s3_valid;
  meta_t s3_meta;
  logic signed [PHASE_W-1:0] s3_phase;
  logic signed [RATE_W-1:0] s3_rate;
  logic signed [PROD_W-1:0] s3_advance;
  logic signed [TERM_W-1:0] s3_vote;
  logic s3_counted;
  logic s3_same;
  logic s3_restart;
  logic [CODE_W-1:0] s3_code;
  logic [1:0] s3_move;

  // stage 4, innovation
  logic s4_valid;
  meta_t s4_meta;
  logic signed [SUM_W-1:0] s4_predicted;
  logic signed [SUM_W-1:0] s4_measured;
  logic signed [RATE_W-1:0] s4_rate;
  logic s4_use;
  logic s4_restart;
  logic [CODE_W-1:0] s4_code;
  logic [1:0] s4_move;

  // stage 5, state update and write
  logic s5_valid;
  meta_t s5_meta;
  logic signed [SUM_W-1:0] s5_predicted;
  logic signed [SUM_W-1:0] s5_innovation;
  logic signed [RATE_W-1:0] s5_rate;
  logic [CODE_W-1:0] s5_code;
  logic [1:0] s5_move;
  logic s5_restart;
  logic signed [SUM_W-1:0] s5_phase_sum;
  logic signed [SUM_W+RATE_FRAC_W-1:0] s5_rate_step;
  logic signed [SUM_W+RATE_FRAC_W-1:0] s5_rate_sum;
  logic signed [PHASE_W-1:0] s5_phase_new;
  logic signed [RATE_W-1:0] s5_rate_new;

  // stage 6, lead product
  logic s6_valid;
  meta_t s6_meta;
  logic signed [PHASE_W-1:0] s6_phase;
  logic signed [RATE_W-1:0] s6_rate;
  logic [CODE_W-1:0] s6_code;
  logic [1:0] s6_move;

  // stage 7, target and group word
  logic s7_valid;
  meta_t s7_meta;
  logic signed [PHASE_W-1:0] s7_phase;
  logic signed [PROD_W-1:0] s7_lead;
  logic [CODE_W-1:0] s7_code;
  logic [1:0] s7_move;
  logic signed [SUM_W-1:0] s7_sum;
  logic signed [SUM_W-1:0] s7_rounded;
  logic [SHW_W-1:0] s7_target;
  logic [GROUP_BITS-1:0][SHW_W-1:0] collected;
  logic [GROUP_BITS-1:0][SHW_W-1:0] complete;
  logic push;
  logic unused_count;
  logic unused_bits;

  // output queue
  logic fifo_valid;
  logic [ENTRY_W-1:0] fifo_data;
  logic [RESERVE_W-1:0] fifo_count;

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
      mode_settle <= 1'b0;
      mode_handoff <= 1'b0;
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
        mode_settle <= settle;
        mode_handoff <= handoff;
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
            codes_q <= code_rd[r][g*GROUP_BITS+:GROUP_BITS];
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

  assign write_state = {s5_phase_new, s5_rate_new, s5_code};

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

  // state and votes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) s1_meta <= issue_meta;
    if (s1_valid) begin
      s2_meta <= s1_meta;
      {s2_phase, s2_rate, s2_last} <= bank_rdata[s1_meta.bank];
      s2_err <= $signed(take_diff[s1_meta.lane]);
      s2_total <= take_total[s1_meta.lane];
      s2_code <= codes_q[s1_meta.lane];
    end
  end

  // The vote term is limited to two steps. Beyond its jitter a lane's votes
  // saturate, and a larger term only widens the loop's swing.
  always_comb begin
    s2_scaled = (TERM_W'(s2_err) <<< FRAC_W) >>> kp_shift;
    if (s2_scaled > VOTE_LIMIT) s2_vote = VOTE_LIMIT;
    else if (s2_scaled < -VOTE_LIMIT) s2_vote = -VOTE_LIMIT;
    else s2_vote = s2_scaled;
  end

  // settle decision
  always_comb begin
    s2_size = s2_err[VOTE_W-1] ? VOTE_W'(-s2_err) : VOTE_W'(s2_err);
    s2_one_sided = (s2_total >= VOTE_W'(MIN_VOTES)) && ({s2_size, 2'b00} >= {2'b00, s2_total});
    s2_last_up = 1'b0;
    s2_last_down = 1'b0;
    s2_last_run = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if ((s2_meta.rank == RANK_W'(r)) && (s2_meta.group == 5'(l / GROUP_BITS)) &&
            (s2_meta.lane == LANE_IDX_W'(l % GROUP_BITS))) begin
          s2_last_up   = last_up[r][l];
          s2_last_down = last_down[r][l];
          s2_last_run  = last_run[r][l];
        end
      end
    end
    s2_early = s2_one_sided && !s2_err[VOTE_W-1];
    s2_late = s2_one_sided && s2_err[VOTE_W-1];
    s2_up = s2_early && (s2_code != CODE_MAX);
    s2_down = s2_late && (s2_code != '0);
    s2_travel = s2_last_run && ((s2_up && s2_last_up) || (s2_down && s2_last_down));
  end

  // A lane that moves the same way in three rounds in a row is still on its
  // way to the centre. A lane that follows drift moves at most twice in a row,
  // so it does not keep settle going.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_up   <= '0;
      last_down <= '0;
      last_run  <= '0;
      travelled <= 1'b0;
    end else if (settle_reset) begin
      last_up   <= '0;
      last_down <= '0;
      last_run  <= '0;
      travelled <= 1'b0;
    end else begin
      if (start && !issuing) travelled <= 1'b0;
      if (s2_valid && mode_settle && s2_meta.write) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            if ((s2_meta.rank == RANK_W'(r)) && (s2_meta.group == 5'(l / GROUP_BITS)) &&
                (s2_meta.lane == LANE_IDX_W'(l % GROUP_BITS))) begin
              last_up[r][l]   <= s2_up;
              last_down[r][l] <= s2_down;
              last_run[r][l]  <= (s2_up && last_up[r][l]) || (s2_down && last_down[r][l]);
            end
          end
        end
        if (s2_travel) travelled <= 1'b1;
      end
    end
  end

  // rate advance and vote term
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_meta <= s2_meta;
      s3_phase <= s2_phase;
      s3_rate <= s2_rate;
      s3_advance <= PROD_W'(s2_rate) * $signed({1'b0, elapsed});
      if (!mode_settle) s3_vote <= s2_vote;
      else if (s2_err == '0) s3_vote <= '0;
      else if (s2_err[VOTE_W-1]) s3_vote <= -TERM_W'(HALF);
      else s3_vote <= TERM_W'(HALF);
      s3_counted <= !mode_handoff && (s2_total >= VOTE_W'(MIN_VOTES));
      s3_same <= mode_settle || (s2_code == s2_last);
      s3_restart <= mode_settle && s2_travel;
      s3_code <= s2_code;
      if (!mode_settle) s3_move <= 2'b00;
      else if (s2_up) s3_move <= 2'b01;
      else if (s2_down) s3_move <= 2'b11;
      else s3_move <= 2'b00;
    end
  end

  // Settle measures a lane half a step from its new code on the side its votes
  // lean to, because the scale that KP_SHIFT gives the votes is set for a
  // tracking interval, not for one round.
  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_meta <= s3_meta;
      s4_predicted <= SUM_W'(s3_phase) + SUM_W'(s3_advance >>> RATE_FRAC_W);
      s4_measured <= ((SUM_W'(s3_code) + SUM_W'($signed(s3_move))) <<< FRAC_W) + SUM_W'(s3_vote);
      s4_rate <= s3_rate;
      s4_use <= s3_counted && s3_same;
      s4_restart <= s3_restart;
      s4_code <= s3_code;
      s4_move <= s3_move;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_meta <= s4_meta;
      s5_predicted <= s4_predicted;
      s5_innovation <= s4_use ? s4_measured - s4_predicted : '0;
      s5_rate <= s4_rate;
      s5_code <= s4_code + CODE_W'($signed(s4_move));
      s5_move <= s4_move;
      s5_restart <= s4_restart;
    end
  end

  // phase takes half the innovation and the rate a shifted share
  always_comb begin
    s5_phase_sum = s5_predicted + (s5_innovation >>> 1);
    s5_rate_step = ((SUM_W + RATE_FRAC_W)'(s5_innovation) <<< RATE_FRAC_W) >>> ki_shift;
    s5_rate_sum  = (SUM_W + RATE_FRAC_W)'(s5_rate) + s5_rate_step;

    if (s5_phase_sum > PHASE_MAX) s5_phase_new = PHASE_W'(PHASE_MAX);
    else if (s5_phase_sum < PHASE_MIN) s5_phase_new = PHASE_W'(PHASE_MIN);
    else s5_phase_new = PHASE_W'(s5_phase_sum);

    if (s5_rate_sum > RATE_MAX) s5_rate_new = RATE_W'(RATE_MAX);
    else if (s5_rate_sum < RATE_MIN) s5_rate_new = RATE_W'(RATE_MIN);
    else s5_rate_new = RATE_W'(s5_rate_sum);

    // a lane still on its way restarts from its new code, so its steps are not taken for drift
    if (mode_init || s5_restart) begin
      s5_phase_new = PHASE_W'(s5_code) <<< FRAC_W;
      s5_rate_new  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_meta  <= s5_meta;
      s6_phase <= s5_phase_new;
      s6_rate  <= s5_rate_new;
      s6_code  <= s5_code;
      s6_move  <= s5_move;
    end
    if (s6_valid) begin
      s7_meta  <= s6_meta;
      s7_phase <= s6_phase;
      if (mode_handoff) s7_lead <= '0;
      else s7_lead <= PROD_W'(s6_rate) * $signed({1'b0, lead});
      s7_code <= s6_code;
      s7_move <= s6_move;
    end
  end

  // extrapolated target, rounded to nearest, the phase alone at hand-off
  always_comb begin
    s7_sum = SUM_W'(s7_phase) + SUM_W'(s7_lead >>> RATE_FRAC_W) + SUM_W'(1 << (FRAC_W - 1));
    s7_rounded = s7_sum >>> FRAC_W;
    if (mode_settle) begin
      s7_target = SHW_W'(s7_code);
    end else if (s7_rounded > TARGET_MAX) begin
      s7_target = SHW_W'(TARGET_MAX);
    end else if (s7_rounded < TARGET_MIN) begin
      s7_target = SHW_W'(TARGET_MIN);
    end else begin
      s7_target = SHW_W'(s7_rounded);
    end

    complete = collected;
    complete[s7_meta.lane] = s7_target;
  end

  always_ff @(posedge clk) begin
    if (s7_valid) collected <= complete;
  end

  assign push = s7_valid && s7_meta.last && s7_meta.write;

  gly_trk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({s7_meta.rank, s7_meta.group, complete}),
      .pop(out_pop),
      .valid(fifo_valid),
      .data(fifo_data),
      .count(fifo_count)
  );

  assign out_valid = fifo_valid;
  assign {out_rank, out_group, out_value} = fifo_data;

  assign busy = issuing || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid || s6_valid ||
      s7_valid || (reserved != '0);

  // space is tracked by the reservation count
  assign unused_count = ^fifo_count;
  assign unused_bits = ^{s7_meta.bank, s7_meta.addr, s7_sum[FRAC_W-1:0], s7_move, s3_move};

endmodule
