module gly_trk_osc
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    localparam int LANES = GROUPS * GROUP_BITS,
    localparam int CODE_W = COARSE_W + FINE_W,
    localparam int SHW_W = RE_COARSE_W + FINE_W + 2
) (
    input logic clk,
    input logic rst_n,

    // run control
    input  logic              start,
    input  logic              store,
    input  logic [RANK_W-1:0] start_rank,
    input  logic              stop,
    input  logic              abort,
    input  logic              restart,
    input  logic              settle,
    input  logic              window_end,
    output logic              busy,
    output logic [ RANKS-1:0] baseline_valid,
    output logic [      15:0] first_count,
    output logic              reject,

    // settings
    input logic [TBL_IDX_W-1:0] start_idx,
    input logic [  TBL_IDX_W:0] start_cnt,
    input logic [TBL_IDX_W-1:0] read_idx,
    input logic [  TBL_IDX_W:0] read_cnt,
    input logic [         15:0] wait_clks,
    input logic [         15:0] gain,
    input logic [         15:0] lead,
    input logic [         15:0] bound,
    input logic [          3:0] rate_shift,

    // table jobs
    output logic                 job_req,
    output logic [   RANK_W-1:0] job_rank,
    output logic [TBL_IDX_W-1:0] job_tbl_start,
    output logic [  TBL_IDX_W:0] job_tbl_count,
    input  logic                 job_done,

    // mode-register reads and codes
    input logic                                     mrr_valid,
    input logic                                     mrr_slot,
    input logic [RANK_W-1:0]                        mrr_rank,
    input logic [GROUPS-1:0][MRD_W-1:0]             mrr_data,
    input logic                                     reads_idle,
    input logic [ RANKS-1:0][LANES-1:0][CODE_W-1:0] code_wr,

    // group writes
    output logic                             out_valid,
    output logic [    RANK_W-1:0]            out_rank,
    output logic [           4:0]            out_group,
    output logic [GROUP_BITS-1:0][SHW_W-1:0] out_value,
    input  logic                             out_pop
);

  localparam int COUNT_W = 16;
  localparam int DELTA_W = COUNT_W + 1;
  localparam int GAIN_SHIFT = 8;
  localparam int SLOTS = RANKS * GROUPS;
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int WORD_W = COUNT_W + GROUP_BITS * CODE_W;
  localparam int FIFO_DEPTH = 4;
  localparam int RESERVE_W = $clog2(FIFO_DEPTH + 1);
  localparam int ENTRY_W = RANK_W + 5 + GROUP_BITS * SHW_W;

  // rate in 2^-20 count per clock, corrections in 2^-4 count
  localparam int RATE_W = 20;
  localparam int RATE_FRAC_W = 20;
  localparam int CORR_FRAC_W = 4;
  localparam int SPAN_W = 16;
  localparam int SPAN_SUM_W = SPAN_W + 2;
  localparam int PROD_W = RATE_W + SPAN_W;
  localparam int INNOV_W = DELTA_W + RATE_FRAC_W + 2;
  localparam int NUM_W = DELTA_W + CORR_FRAC_W + 2;
  localparam int SCALED_W = NUM_W + 16;
  localparam logic signed [INNOV_W-1:0] RATE_MAX = INNOV_W'((1 << (RATE_W - 1)) - 1);
  localparam logic signed [INNOV_W-1:0] RATE_MIN = -RATE_MAX;

  // a rate of 2^-12 count per clock or more is taken as a drift direction
  localparam logic signed [RATE_W-1:0] SURE_RATE = RATE_W'(1 << 8);
  localparam logic signed [RATE_W-1:0] SURE_RATE_NEG = -SURE_RATE;

  // correction limit, one code range either way, keeps the sum inside the shadow word
  localparam logic signed [SCALED_W-1:0] CORR_MAX = SCALED_W'((1 << CODE_W) - 1);
  localparam logic signed [SCALED_W-1:0] CORR_MIN = -CORR_MAX;

  // reads can retire two cycles after the job reports done
  localparam logic [1:0] LAG = 2'd2;

  // rate gain shift for a gap of elapsed clocks, the power of two at or above
  // the gap once that is longer than 2^shift
  function automatic logic [4:0] gap_shift(logic [15:0] elapsed, logic [4:0] shift);
    logic [4:0] result;
    result = shift;
    for (int s = 0; s < 16; s++) begin
      if ((elapsed > (16'(1) << s)) && (5'(s + 1) > result)) result = 5'(s + 1);
    end
    return result;
  endfunction

  typedef enum logic [2:0] {
    OSC_IDLE,
    OSC_START,
    OSC_WAIT,
    OSC_READ,
    OSC_DRAIN,
    OSC_GROUPS,
    OSC_FLUSH
  } osc_state_e;

  osc_state_e state;
  logic store_run;
  logic [RANK_W-1:0] rank;
  logic job_out;
  logic [15:0] timer;
  logic [1:0] gap;
  logic [GROUPS-1:0][COUNT_W-1:0] counts;
  logic [4:0] group;
  logic [SLOT_W-1:0] slot;
  logic [RESERVE_W-1:0] reserved;
  logic issue;
  logic issue_last;
  logic halt;
  logic ended;
  logic measured;

  // measurement times
  logic [15:0] read_clocks;
  logic [RANKS-1:0][15:0] since;
  logic [15:0] run_elapsed;
  logic [SPAN_SUM_W-1:0] span_sum;
  logic [SPAN_W-1:0] run_span;
  logic run_relearn;
  logic [RANKS-1:0] lead_on;
  logic [RANKS-1:0] relearn;
  logic [4:0] lead_shift;
  logic run_lead_on;
  logic [15:0] window_clocks;
  logic [15:0] window_interval;
  logic [15:0] run_lead;

  // per group estimate, last accepted count and rate
  logic [SLOTS-1:0][COUNT_W-1:0] last_count;
  logic [SLOTS-1:0][RATE_W-1:0] rate;
  // age of last_count at the end of the rank's previous measurement
  logic [SLOTS-1:0][15:0] missed;

  // baseline memory
  logic ram_en;
  logic ram_we;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  logic [GROUP_BITS-1:0][CODE_W-1:0] group_codes;

  // correction pipeline
  logic c1_valid;
  logic [RANK_W-1:0] c1_rank;
  logic [4:0] c1_group;
  logic [SLOT_W-1:0] c1_slot;
  logic [COUNT_W-1:0] c1_count;

  logic c2_valid;
  logic [RANK_W-1:0] c2_rank;
  logic [4:0] c2_group;
  logic [SLOT_W-1:0] c2_slot;
  logic [COUNT_W-1:0] c2_count;
  logic signed [DELTA_W-1:0] c2_delta;
  logic signed [DELTA_W-1:0] c2_step;
  logic signed [RATE_W-1:0] c2_rate;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c2_codes;
  logic [16:0] gap_sum;
  logic [15:0] c2_elapsed;
  logic [DELTA_W-1:0] c2_distance;

  logic c3_valid;
  logic [RANK_W-1:0] c3_rank;
  logic [4:0] c3_group;
  logic [SLOT_W-1:0] c3_slot;
  logic [COUNT_W-1:0] c3_count;
  logic signed [DELTA_W-1:0] c3_delta;
  logic signed [DELTA_W-1:0] c3_step;
  logic signed [RATE_W-1:0] c3_rate;
  logic signed [PROD_W-1:0] c3_advance;
  logic [15:0] c3_elapsed;
  logic c3_hold;
  logic [4:0] c3_shift;
  logic c3_keep;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c3_codes;
  logic signed [INNOV_W-1:0] c3_innovation;
  logic signed [INNOV_W-1:0] c3_sum;
  logic signed [RATE_W-1:0] c3_rate_new;

  logic c4_valid;
  logic [RANK_W-1:0] c4_rank;
  logic [4:0] c4_group;
  logic signed [DELTA_W-1:0] c4_delta;
  logic signed [RATE_W-1:0] c4_rate;
  logic c4_keep;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c4_codes;
  logic c4_sure;

  logic c5_valid;
  logic [RANK_W-1:0] c5_rank;
  logic [4:0] c5_group;
  logic signed [DELTA_W-1:0] c5_delta;
  logic signed [PROD_W-1:0] c5_lead;
  logic c5_keep;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c5_codes;
  logic c5_sure;
  logic c5_rising;

  logic c6_valid;
  logic [RANK_W-1:0] c6_rank;
  logic [4:0] c6_group;
  logic signed [NUM_W-1:0] c6_number;
  logic signed [15:0] c6_gain;
  logic c6_keep;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c6_codes;
  logic c6_sure;
  logic c6_rising;

  logic c7_valid;
  logic [RANK_W-1:0] c7_rank;
  logic [4:0] c7_group;
  logic signed [SCALED_W-1:0] c7_product;
  logic c7_keep;
  logic [GROUP_BITS-1:0][CODE_W-1:0] c7_codes;
  logic c7_sure;
  logic c7_rising;
  logic signed [SCALED_W-1:0] c7_bias;
  logic signed [SCALED_W-1:0] c7_scaled;
  logic signed [CODE_W:0] c7_corr;
  logic [GROUP_BITS-1:0][SHW_W-1:0] c7_value;
  logic push;
  logic drop;

  logic fifo_valid;
  logic [ENTRY_W-1:0] fifo_data;

  // A stop lets a measurement run to the end of its reads and then drops its
  // count. Only an abort cuts it short.
  assign halt = stop && abort;
  assign ended = (state == OSC_DRAIN) && (gap == '0) && reads_idle;
  assign issue = (state == OSC_GROUPS) && !stop && (store_run || (reserved < RESERVE_W'(FIFO_DEPTH)));
  assign issue_last = group == 5'(GROUPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= OSC_IDLE;
      store_run <= 1'b0;
      rank <= '0;
      job_out <= 1'b0;
      timer <= '0;
      gap <= '0;
      group <= '0;
      slot <= '0;
    end else begin
      gap <= (gap != '0) ? gap - 2'd1 : '0;
      job_out <= 1'b0;

      unique case (state)
        OSC_IDLE: begin
          if (start) begin
            state <= OSC_START;
            store_run <= store;
            rank <= start_rank;
            job_out <= 1'b1;
          end
        end

        OSC_START: begin
          if (job_done) begin
            state <= halt ? OSC_IDLE : OSC_WAIT;
            timer <= wait_clks;
          end
        end

        OSC_WAIT: begin
          if (halt) begin
            state <= OSC_IDLE;
          end else if (timer == '0) begin
            state   <= OSC_READ;
            job_out <= 1'b1;
          end else begin
            timer <= timer - 16'd1;
          end
        end

        OSC_READ: begin
          if (job_done) begin
            state <= halt ? OSC_IDLE : OSC_DRAIN;
            gap   <= LAG;
          end
        end

        OSC_DRAIN: begin
          if (halt || (ended && stop)) begin
            state <= OSC_IDLE;
          end else if (ended) begin
            state <= OSC_GROUPS;
            group <= '0;
            slot  <= SLOT_W'(rank) * SLOT_W'(GROUPS);
          end
        end

        OSC_GROUPS: begin
          if (stop) begin
            state <= OSC_FLUSH;
          end else if (issue) begin
            group <= group + 5'(1);
            slot  <= slot + SLOT_W'(1);
            if (issue_last) state <= OSC_FLUSH;
          end
        end

        OSC_FLUSH: begin
          if (!c1_valid && !c2_valid && !c3_valid && !c4_valid && !c5_valid && !c6_valid &&
              !c7_valid && (reserved == '0)) begin
            state <= OSC_IDLE;
          end
        end

        default: state <= OSC_IDLE;
      endcase
    end
  end

  assign job_req = job_out;
  assign job_rank = rank;
  assign job_tbl_start = (state == OSC_READ) ? read_idx : start_idx;
  assign job_tbl_count = (state == OSC_READ) ? read_cnt : start_cnt;

  assign measured = ended && !stop;

  // A settle target leads by no more than the last window interval, because
  // the next settle window applies it in full. A rank takes no lead until a
  // tracking count or a count without a rate has followed its baseline,
  // because the first count after a baseline turns any step since then into
  // rate.
  always_comb begin
    run_lead_on = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (rank == RANK_W'(r)) run_lead_on = lead_on[r];
    end
    if (!settle) run_lead = lead;
    else if (!run_lead_on) run_lead = '0;
    else run_lead = (window_interval < lead) ? window_interval : lead;
  end

  assign span_sum = SPAN_SUM_W'(run_lead) + SPAN_SUM_W'(read_clocks) + SPAN_SUM_W'(wait_clks >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_clocks <= '0;
      since <= '0;
      run_elapsed <= '0;
      run_span <= '0;
      run_relearn <= 1'b0;
      lead_on <= '0;
      relearn <= '0;
      lead_shift <= '0;
      window_clocks <= '0;
      window_interval <= '0;
    end else begin
      if (window_end) begin
        window_clocks   <= 16'd1;
        window_interval <= window_clocks;
      end else if (window_clocks != '1) begin
        window_clocks <= window_clocks + 16'd1;
      end

      if ((state == OSC_WAIT) && (timer == '0)) begin
        read_clocks <= '0;
      end else if (read_clocks != '1) begin
        read_clocks <= read_clocks + 16'd1;
      end

      for (int r = 0; r < RANKS; r++) begin
        if (restart) begin
          since[r] <= '1;
        end else if (measured && (rank == RANK_W'(r))) begin
          since[r] <= '0;
        end else if (since[r] != '1) begin
          since[r] <= since[r] + 16'd1;
        end
      end

      for (int r = 0; r < RANKS; r++) begin
        if (rank == RANK_W'(r)) begin
          if (store_run && (state == OSC_START)) lead_on[r] <= 1'b0;
          else if (measured && !store_run && (!settle || (since[r] == '1))) lead_on[r] <= 1'b1;
        end
      end

      for (int r = 0; r < RANKS; r++) begin
        if (restart) relearn[r] <= 1'b1;
        else if ((rank == RANK_W'(r)) && store_run && (state == OSC_START)) relearn[r] <= 1'b0;
        else if (measured && (rank == RANK_W'(r))) relearn[r] <= !store_run && (since[r] == '1);
      end

      lead_shift <= gap_shift(lead, 5'd0);

      if (measured) begin
        run_span <= (span_sum[SPAN_SUM_W-1:SPAN_W] != '0) ? '1 : span_sum[SPAN_W-1:0];
        for (int r = 0; r < RANKS; r++) begin
          if (rank == RANK_W'(r)) begin
            run_elapsed <= since[r];
            run_relearn <= relearn[r];
          end
        end
      end
    end
  end

  // slot 0 is the low byte of a group's count, slot 1 the high byte
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts <= '0;
      first_count <= '0;
    end else begin
      if ((state == OSC_WAIT) && (timer == '0)) begin
        counts <= '0;
      end else if (mrr_valid && (mrr_rank == rank) && ((state == OSC_READ) || (state == OSC_DRAIN))) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (mrr_slot) counts[g][15:8] <= mrr_data[g];
          else counts[g][7:0] <= mrr_data[g];
        end
      end

      if (measured && (rank == '0)) begin
        first_count <= counts[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      baseline_valid <= '0;
    end else if ((state == OSC_GROUPS) && issue && issue_last && store_run) begin
      for (int r = 0; r < RANKS; r++) begin
        if (rank == RANK_W'(r)) baseline_valid[r] <= 1'b1;
      end
    end
  end

  // a baseline word holds a group's count and its write codes
  always_comb begin
    group_codes = '0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if ((rank == RANK_W'(r)) && (group == 5'(g))) begin
          group_codes = code_wr[r][g*GROUP_BITS+:GROUP_BITS];
        end
      end
    end
  end

  assign ram_en = issue;
  assign ram_we = store_run;
  assign ram_wdata = {counts[group], group_codes};

  gly_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(WORD_W)
  ) u_baseline (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(slot),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // queue space is reserved when a group is read and released when a rejected group leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + RESERVE_W'(issue && !store_run) - RESERVE_W'(out_pop) - RESERVE_W'(drop);
    end
  end

  // estimates of the group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
      c5_valid <= 1'b0;
      c6_valid <= 1'b0;
      c7_valid <= 1'b0;
    end else begin
      c1_valid <= issue;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
      c5_valid <= c4_valid;
      c6_valid <= c5_valid && !store_run;
      c7_valid <= c6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      c1_rank  <= rank;
      c1_group <= group;
      c1_slot  <= slot;
      c1_count <= counts[group];
    end
  end

  // difference against the baseline and the last count
  assign gap_sum = {1'b0, run_elapsed} + {1'b0, missed[c1_slot]};

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      c2_rank  <= c1_rank;
      c2_group <= c1_group;
      c2_slot  <= c1_slot;
      c2_count <= c1_count;
      c2_delta <= $signed({1'b0, c1_count}) - $signed({1'b0, ram_rdata[WORD_W-1-:COUNT_W]});
      c2_step  <= $signed({1'b0, c1_count}) - $signed({1'b0, last_count[c1_slot]});
      c2_rate  <= store_run ? '0 : $signed(rate[c1_slot]);
      c2_codes <= ram_rdata[GROUP_BITS*CODE_W-1:0];
      c2_elapsed <= gap_sum[16] ? '1 : gap_sum[15:0];
    end
  end

  assign c2_distance = c2_delta[DELTA_W-1] ? DELTA_W'(-c2_delta) : DELTA_W'(c2_delta);

  always_ff @(posedge clk) begin
    if (c2_valid) begin
      c3_rank <= c2_rank;
      c3_group <= c2_group;
      c3_slot <= c2_slot;
      c3_count <= c2_count;
      c3_delta <= c2_delta;
      c3_step <= c2_step;
      c3_rate <= c2_rate;
      c3_advance <= PROD_W'(c2_rate) * $signed({1'b0, c2_elapsed});
      c3_elapsed <= c2_elapsed;
      c3_hold <= c2_elapsed == '1;
      c3_shift <= gap_shift(c2_elapsed, run_relearn ? lead_shift : {1'b0, rate_shift});
      c3_keep <= store_run || (bound == '0) || (c2_distance <= DELTA_W'(bound));
      c3_codes <= c2_codes;
    end
  end

  // Rate update, none on a baseline or after a long gap. A gap longer than
  // 2^rate_shift divides by the power of two at or above it instead, so that
  // one count never corrects more than its own rate error.
  always_comb begin
    c3_innovation = (INNOV_W'(c3_step) <<< RATE_FRAC_W) - INNOV_W'(c3_advance);
    c3_sum = INNOV_W'(c3_rate) + (c3_innovation >>> c3_shift);
    if (store_run || c3_hold) c3_rate_new = c3_rate;
    else if (c3_sum > RATE_MAX) c3_rate_new = RATE_W'(RATE_MAX);
    else if (c3_sum < RATE_MIN) c3_rate_new = RATE_W'(RATE_MIN);
    else c3_rate_new = RATE_W'(c3_sum);
  end

  // A rejected count leaves the group's count and rate as they were, so the
  // gap of its next count runs from the count it still holds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_count <= '0;
      rate <= '0;
      missed <= '0;
    end else if (restart) begin
      rate <= '0;
    end else if (c3_valid && c3_keep) begin
      last_count[c3_slot] <= c3_count;
      rate[c3_slot] <= c3_rate_new;
      missed[c3_slot] <= '0;
    end else if (c3_valid) begin
      missed[c3_slot] <= c3_elapsed;
    end
  end

  always_ff @(posedge clk) begin
    if (c3_valid) begin
      c4_rank  <= c3_rank;
      c4_group <= c3_group;
      c4_delta <= c3_delta;
      c4_rate  <= c3_rate_new;
      c4_keep  <= c3_keep;
      c4_codes <= c3_codes;
      c4_sure  <= (c3_rate_new >= SURE_RATE) || (c3_rate_new <= SURE_RATE_NEG);
    end
    if (c4_valid) begin
      c5_rank   <= c4_rank;
      c5_group  <= c4_group;
      c5_delta  <= c4_delta;
      c5_lead   <= PROD_W'(c4_rate) * $signed({1'b0, run_span});
      c5_keep   <= c4_keep;
      c5_codes  <= c4_codes;
      c5_sure   <= c4_sure;
      c5_rising <= c4_rate[RATE_W-1] == gain[15];
    end
    if (c5_valid) begin
      c6_rank <= c5_rank;
      c6_group <= c5_group;
      c6_number <= (NUM_W'(c5_delta) <<< CORR_FRAC_W) +
          NUM_W'(c5_lead >>> (RATE_FRAC_W - CORR_FRAC_W));
      c6_gain <= $signed(gain);
      c6_keep <= c5_keep;
      c6_codes <= c5_codes;
      c6_sure <= c5_sure;
      c6_rising <= c5_rising;
    end
    if (c6_valid) begin
      c7_rank    <= c6_rank;
      c7_group   <= c6_group;
      c7_product <= SCALED_W'(c6_number) * SCALED_W'(c6_gain);
      c7_keep    <= c6_keep;
      c7_codes   <= c6_codes;
      c7_sure    <= c6_sure;
      c7_rising  <= c6_rising;
    end
  end

  // scaled correction, rounded toward the drift once its rate is sure, else to nearest
  always_comb begin
    if (!c7_sure) c7_bias = SCALED_W'(1 << (GAIN_SHIFT + CORR_FRAC_W - 1));
    else if (c7_rising) c7_bias = SCALED_W'((1 << (GAIN_SHIFT + CORR_FRAC_W)) - 1);
    else c7_bias = '0;
    c7_scaled = (c7_product + c7_bias) >>> (GAIN_SHIFT + CORR_FRAC_W);
    if (c7_scaled > CORR_MAX) c7_corr = CORR_MAX[CODE_W:0];
    else if (c7_scaled < CORR_MIN) c7_corr = CORR_MIN[CODE_W:0];
    else c7_corr = c7_scaled[CODE_W:0];
    for (int b = 0; b < GROUP_BITS; b++) begin
      c7_value[b] = SHW_W'(c7_codes[b]) + SHW_W'(c7_corr);
    end
  end

  assign push   = c7_valid && c7_keep;
  assign drop   = c7_valid && !c7_keep;
  assign reject = drop;

  gly_trk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({c7_rank, c7_group, c7_value}),
      .pop(out_pop),
      .valid(fifo_valid),
      .data(fifo_data)
  );

  assign out_valid = fifo_valid;
  assign {out_rank, out_group, out_value} = fifo_data;

  assign busy = (state != OSC_IDLE) || (reserved != '0);

endmodule
