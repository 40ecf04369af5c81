module gly_lvl
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    localparam int CODE_W = COARSE_W + FINE_W,
    localparam int RE_W = RE_COARSE_W + FINE_W
) (
    input logic                           clk,
    input logic                           rst_n,
          gly_cfg_if.unit                 cfg,
          gly_step_if.engine              step,
          gly_cres_if.user                cres,
          gly_code_if.user                code,
          gly_shw_if.src                  shw,
    input logic                           strobe_accepted,
    input logic              [GROUPS-1:0] wl_fb
);

  localparam int UI = 2 ** FINE_W;
  localparam int HALF = 2 ** (FINE_W - 1);
  localparam int WINDOW = 2 * BEATS;
  localparam int OFFSET_W = $clog2(WINDOW);
  localparam int SHW_W = RE_W + 2;
  localparam int SPAN_W = RE_W + 3;
  localparam int TAPS = 64;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam logic [RE_W-1:0] CODE_MAX = RE_W'(2 ** CODE_W - 1);
  localparam logic [RE_W-1:0] RE_MAX = '1;
  localparam logic [4:0] GROUP_LAST = 5'(GROUPS - 1);
  localparam logic [1:0] COARSE_LAST = 2'd3;
  localparam logic [1:0] DRAIN_LAST = 2'd1;
  localparam logic [1:0] EVAL_LAST = 2'd3;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT,
    ST_FILL,
    ST_COLLECT,
    ST_SEARCH,
    ST_DRAIN,
    ST_EVAL,
    ST_FINAL,
    ST_RESTORE
  } state_e;

  typedef enum logic [2:0] {
    PH_COARSE,
    PH_MID,
    PH_BEAT,
    PH_SWEEP,
    PH_END
  } phase_e;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_COARSE,
    OP_BEAT,
    OP_SWEEP_START,
    OP_SWEEP_NEXT,
    OP_FINAL,
    OP_RESTORE
  } op_e;

  state_e state;
  phase_e phase;
  op_e op;

  // step context
  logic gate;
  logic [RANK_W-1:0] rank;
  logic snapshot_held;
  logic [1:0] coarse_index;
  logic half;
  logic [1:0] count;
  logic [OFFSET_W-1:0] search_offset;
  logic restore_wait;
  logic [RE_COARSE_W-1:0] base;
  logic [WINDOW-1:0] pattern;
  logic [WINDOW-1:0] pattern_mask;
  logic pattern_ok;
  logic [OFFSET_W-1:0] rise;

  logic start_take;
  logic abort_now;
  logic position_clear;
  logic eval_first;
  logic collect_done;
  logic [3:0] total;
  logic beat_read;
  logic sweep_read;
  logic [GROUPS-1:0][RE_W-1:0] start_codes;
  logic [LAT_W-1:0] start_latency;
  logic [LAT_W-1:0] gate_lead;

  // gate pattern as seen at the step start
  logic [WINDOW-1:0] start_mask;
  logic [OFFSET_W-1:0] start_rise;
  logic start_pattern_ok;

  // leveling feedback
  logic strobe_in;
  logic [TAPS-1:1] strobe_history;
  logic [TAPS-1:0] strobe_taps;
  logic fb_take;
  logic [GROUPS-1:0] fb_q;
  logic [3:0] taken;

  // groups
  logic [GROUPS-1:0][RE_W-1:0] target;
  logic [GROUPS-1:0][RE_W-1:0] snapshot;
  logic [GROUPS-1:0] live;
  logic [GROUPS-1:0] in_window;
  logic [GROUPS-1:0] ok;
  logic [GROUPS-1:0] vote;
  logic [GROUPS-1:0] starting;
  logic [GROUPS-1:0] more;
  logic [GROUPS-1:0] found;
  logic [GROUPS-1:0][RE_W-1:0] edge_code;
  logic [GROUPS-1:0][1:0] gate_clean;
  logic [GROUPS-1:0] dqs_valid;
  logic [GROUPS-1:0] dqs_bit;

  // shadow writer
  logic writer_start;
  logic writer_halt;
  logic [4:0] writer_group;
  logic [4:0] load_group;
  logic writer_accept;
  logic writer_last;
  logic writer_finish;

  // middle of the longest run of hits, the first one on a tie, in half UI
  function automatic logic signed [SPAN_W-1:0] run_centre(input logic [3:0] hits);
    logic [2:0] sum;
    if (&hits) sum = 3'd3;
    else if (&hits[2:0]) sum = 3'd2;
    else if (&hits[3:1]) sum = 3'd4;
    else if (&hits[1:0]) sum = 3'd1;
    else if (&hits[2:1]) sum = 3'd3;
    else if (&hits[3:2]) sum = 3'd5;
    else if (hits[0]) sum = 3'd0;
    else if (hits[1]) sum = 3'd2;
    else if (hits[2]) sum = 3'd4;
    else sum = 3'd6;
    return SPAN_W'(sum) << (FINE_W - 1);
  endfunction

  function automatic logic [RE_W-1:0] clip(input logic signed [SPAN_W-1:0] value,
                                           input logic [RE_W-1:0] limit);
    if (value < 0) return '0;
    if (value > $signed({3'b000, limit})) return limit;
    return value[RE_W-1:0];
  endfunction

  assign start_take = (state == ST_IDLE) && step.start;
  assign abort_now = step.abort && (state != ST_IDLE) && (state != ST_RESTORE);
  assign position_clear = (state == ST_FILL) && writer_finish;
  assign eval_first = (state == ST_EVAL) && (count == '0);
  assign total = gate ? cfg.gate_reads : cfg.lvl_strobes;
  assign beat_read = cres.dqs_valid && gate && (state == ST_COLLECT) && (phase == PH_BEAT);
  assign sweep_read = cres.dqs_valid && gate && (state == ST_COLLECT) && (phase == PH_SWEEP);

  always_comb begin
    if (gate) begin
      collect_done = (cres.dqs_valid && cres.dqs_job_last) || (cfg.gate_reads == '0);
    end else begin
      collect_done = taken == cfg.lvl_strobes;
    end
  end

  // snapshot source
  always_comb begin
    start_codes   = '0;
    start_latency = '0;
    for (int r = 0; r < RANKS; r++) begin
      if (step.rank == RANK_W'(r)) begin
        start_latency = cfg.latency[r];
        for (int g = 0; g < GROUPS; g++) begin
          start_codes[g] = (step.kind == STEP_GATE) ? code.re[r][g] : RE_W'(code.wdqs[r][g]);
        end
      end
    end
  end

  // the gate window opens a beat ahead of the preamble, as LATENCY may be a beat high
  assign gate_lead = LAT_W'(cfg.gate_pre_beats) + LAT_W'(1);

  // pattern length, usable pattern and first rising beat
  always_comb begin
    for (int i = 0; i < WINDOW; i++) start_mask[i] = i < int'(cfg.gate_pat_len);
    start_pattern_ok = (cfg.gate_pat_len != '0) && (int'(cfg.gate_pat_len) <= WINDOW) &&
        |(cfg.gate_pattern & start_mask);
    start_rise = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (cfg.gate_pattern[i] && start_mask[i]) start_rise = OFFSET_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      base <= (start_latency > gate_lead) ? RE_COARSE_W'(start_latency - gate_lead) : '0;
      pattern <= cfg.gate_pattern;
      pattern_mask <= start_mask;
      pattern_ok <= start_pattern_ok;
      rise <= start_rise;
      snapshot <= start_codes;
    end
  end

  // step sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      phase <= PH_COARSE;
      op <= OP_NONE;
      gate <= 1'b0;
      rank <= '0;
      snapshot_held <= 1'b0;
      coarse_index <= '0;
      half <= 1'b0;
      count <= '0;
      search_offset <= '0;
      restore_wait <= 1'b0;
      writer_start <= 1'b0;
      writer_halt <= 1'b0;
      step.pos_ready <= 1'b0;
      step.pos_job <= JOB_STROBE;
      step.done <= 1'b0;
      step.status <= SST_NONE;
    end else begin
      op <= OP_NONE;
      writer_start <= 1'b0;
      step.pos_ready <= 1'b0;
      step.done <= 1'b0;

      if (abort_now) begin
        state <= ST_RESTORE;
        writer_halt <= 1'b1;
      end else begin
        case (state)
          ST_IDLE: begin
            if (step.start) begin
              state <= ST_WAIT;
              gate <= step.kind == STEP_GATE;
              rank <= step.rank;
              snapshot_held <= 1'b1;
              coarse_index <= '0;
              half <= 1'b0;
              writer_halt <= 1'b0;
              phase <= (step.kind == STEP_GATE) ? PH_BEAT : PH_COARSE;
              op <= (step.kind == STEP_GATE) ? OP_BEAT : OP_COARSE;
            end else if (step.abort) begin
              // an abort that crosses the done pulse restores the last step once more
              state <= ST_RESTORE;
              writer_halt <= 1'b1;
            end
          end

          ST_WAIT: begin
            if (step.pos_req) begin
              if (phase == PH_MID) begin
                step.pos_ready <= 1'b1;
                step.pos_job <= JOB_TABLE;
                phase <= PH_SWEEP;
              end else begin
                writer_start <= 1'b1;
                state <= (phase == PH_END) ? ST_FINAL : ST_FILL;
              end
            end
          end

          ST_FILL: begin
            if (writer_finish) begin
              state <= ST_COLLECT;
              step.pos_ready <= 1'b1;
              step.pos_job <= gate ? JOB_GATE : JOB_STROBE;
            end
          end

          ST_COLLECT: begin
            if (collect_done) begin
              state <= (phase == PH_BEAT) ? ST_SEARCH : ST_DRAIN;
              count <= '0;
              search_offset <= '0;
            end
          end

          ST_SEARCH: begin
            search_offset <= search_offset + 1'b1;
            if (search_offset == OFFSET_W'(WINDOW - 1)) state <= ST_DRAIN;
          end

          ST_DRAIN: begin
            count <= count + 2'd1;
            if (count == DRAIN_LAST) begin
              state <= ST_EVAL;
              count <= '0;
            end
          end

          // captures in the first cycle, windows settle, the decision in the last
          ST_EVAL: begin
            count <= count + 2'd1;
            if (count == EVAL_LAST) begin
              state <= ST_WAIT;
              case (phase)
                PH_COARSE: begin
                  if (coarse_index != COARSE_LAST) begin
                    coarse_index <= coarse_index + 2'd1;
                    op <= OP_COARSE;
                  end else if (|starting) begin
                    phase <= PH_MID;
                    op <= OP_SWEEP_START;
                  end else begin
                    phase <= PH_END;
                    op <= OP_FINAL;
                  end
                end
                PH_BEAT: begin
                  if (!half) begin
                    half <= 1'b1;
                    op   <= OP_BEAT;
                  end else if (|starting) begin
                    phase <= PH_SWEEP;
                    op <= OP_SWEEP_START;
                  end else begin
                    phase <= PH_END;
                    op <= OP_FINAL;
                  end
                end
                PH_SWEEP: begin
                  if (|more) begin
                    op <= OP_SWEEP_NEXT;
                  end else begin
                    phase <= PH_END;
                    op <= OP_FINAL;
                  end
                end
                default: ;
              endcase
            end
          end

          ST_FINAL: begin
            if (writer_finish) begin
              state <= ST_IDLE;
              step.done <= 1'b1;
              step.status <= (&ok) ? SST_OK : SST_ITEM_FAIL;
            end
          end

          ST_RESTORE: begin
            if (writer_halt) begin
              if (!shw.valid) begin
                writer_halt <= 1'b0;
                restore_wait <= 1'b1;
                op <= snapshot_held ? OP_RESTORE : OP_NONE;
              end
            end else if (restore_wait) begin
              restore_wait <= 1'b0;
              writer_start <= snapshot_held;
            end else if (!writer_start && !shw.valid) begin
              state <= ST_IDLE;
              step.done <= 1'b1;
              step.status <= SST_ABORTED;
            end
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // leveling feedback, sampled FB_DELAY clocks after each strobe of a position
  assign strobe_in   = strobe_accepted && !gate && (state == ST_COLLECT);
  assign strobe_taps = {strobe_history, strobe_in};

  always_ff @(posedge clk) begin
    if (!rst_n || start_take) begin
      strobe_history <= '0;
      fb_take <= 1'b0;
    end else begin
      strobe_history <= strobe_taps[TAPS-2:0];
      fb_take <= strobe_taps[cfg.lvl_fb_delay];
    end
  end

  always_ff @(posedge clk) begin
    fb_q <= wl_fb;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || position_clear) begin
      taken <= '0;
    end else if (fb_take && (state == ST_COLLECT) && (taken != '1)) begin
      taken <= taken + 4'd1;
    end
  end

  // per-group search
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [3:0] ones;
    logic [3:0] hits;
    logic sample_valid;
    logic sample_bit;
    logic edge_valid;
    logic signed [SPAN_W-1:0] gate_centre;
    logic signed [SPAN_W-1:0] centre_raw;
    logic [RE_W-1:0] limit;
    logic [RE_W-1:0] low;
    logic [RE_W-1:0] high;
    logic [RE_W-1:0] centre;
    logic [RE_W-1:0] final_code;

    // votes
    assign sample_valid = gate ? dqs_valid[g] : fb_take && (state == ST_COLLECT);
    assign sample_bit   = gate ? dqs_bit[g] : fb_q[g];

    always_ff @(posedge clk) begin
      if (!rst_n || position_clear) begin
        ones <= '0;
      end else if (sample_valid && sample_bit && (ones != '1)) begin
        ones <= ones + 4'd1;
      end
    end

    assign vote[g] = ones > (total >> 1);

    always_ff @(posedge clk) begin
      if (!rst_n || start_take) begin
        hits <= '0;
      end else if (eval_first && (phase == PH_COARSE)) begin
        hits[coarse_index] <= vote[g];
      end
    end

    // search window
    always_ff @(posedge clk) begin
      centre_raw <= gate ? gate_centre : run_centre(hits);
    end

    assign limit = gate ? RE_MAX : CODE_MAX;

    assign low   = clip(centre_raw - SPAN_W'(UI), limit);

    always_ff @(posedge clk) begin
      high   <= clip(centre_raw + SPAN_W'(UI), limit);
      centre <= clip(centre_raw, limit);
    end

    assign starting[g] = live[g] && (gate ? (gate_clean[g] != '0) : (hits != '0));
    assign more[g] = in_window[g] && (target[g] != high);

    // group state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live[g] <= 1'b0;
        in_window[g] <= 1'b0;
        ok[g] <= 1'b0;
      end else if (start_take) begin
        live[g] <= 1'b1;
        in_window[g] <= 1'b0;
        ok[g] <= 1'b0;
      end else begin
        case (op)
          OP_SWEEP_START: begin
            live[g] <= starting[g];
            in_window[g] <= starting[g];
          end
          OP_SWEEP_NEXT: begin
            if (target[g] == high) in_window[g] <= 1'b0;
          end
          OP_FINAL: begin
            ok[g] <= live[g] && found[g];
          end
          default: ;
        endcase
      end
    end

    assign final_code = !gate ? edge_code[g] :
        (edge_code[g] > RE_W'(cfg.gate_fraction)) ? edge_code[g] - RE_W'(cfg.gate_fraction) : '0;

    always_ff @(posedge clk) begin
      case (op)
        OP_COARSE: target[g] <= RE_W'(coarse_index) << FINE_W;
        OP_BEAT: target[g] <= {base, FINE_W'(0)} + (half ? RE_W'(HALF) : '0);
        OP_SWEEP_START: target[g] <= starting[g] ? low : snapshot[g];
        OP_SWEEP_NEXT: if (in_window[g] && (target[g] != high)) target[g] <= target[g] + 1'b1;
        OP_FINAL: target[g] <= (live[g] && found[g]) ? final_code : snapshot[g];
        OP_RESTORE: target[g] <= snapshot[g];
        default: ;
      endcase
    end

    // edge filter
    assign edge_valid = eval_first && (phase == PH_SWEEP) && live[g] && in_window[g];

    gly_lvl_edge #(
        .CODE_W(RE_W),
        .DIST_W(FINE_W + 1)
    ) u_edge (
        .clk(clk),
        .rst_n(rst_n),
        .clear(start_take || (op == OP_SWEEP_START)),
        .stable(cfg.lvl_stable),
        .code(target[g]),
        .centre(centre),
        .vote_valid(edge_valid),
        .vote(vote[g]),
        .found(found[g]),
        .edge_code(edge_code[g])
    );

    // gate beat search and sweep samples
    gly_lvl_gate #(
        .FINE_W(FINE_W)
    ) u_gate (
        .clk(clk),
        .rst_n(rst_n),
        .step_clear(start_take),
        .position_clear(position_clear && (phase == PH_BEAT)),
        .half(half),
        .beat_read(beat_read),
        .sweep_read(sweep_read),
        .window(cres.dqs_win[g]),
        .pattern(pattern),
        .pattern_mask(pattern_mask),
        .search_step(state == ST_SEARCH),
        .search_usable(pattern_ok),
        .search_offset(search_offset),
        .base(base),
        .rise(rise),
        .target_beat(target[g][RE_W-1:FINE_W]),
        .clean(gate_clean[g]),
        .centre(gate_centre),
        .dqs_valid(dqs_valid[g]),
        .dqs_bit(dqs_bit[g])
    );
  end

  // shadow writer, one group per accepted item
  assign writer_accept = shw.valid && shw.ready;
  assign writer_last = writer_group == GROUP_LAST;
  assign writer_finish = writer_accept && writer_last;
  assign load_group = writer_start ? '0 : writer_group + 5'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shw.valid <= 1'b0;
      writer_group <= '0;
    end else if (writer_start || (writer_accept && !writer_last && !writer_halt)) begin
      shw.valid <= 1'b1;
      writer_group <= load_group;
    end else if (writer_accept) begin
      shw.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_start || (writer_accept && !writer_last && !writer_halt)) begin
      shw.value <= '0;
      shw.value[0] <= SHW_W'(target[load_group[GROUP_W-1:0]]);
    end
  end

  assign shw.kind  = gate ? CODE_RE : CODE_WDQS;
  assign shw.rank  = rank;
  assign shw.group = writer_group;
  assign shw.mask  = GROUP_BITS'(1);
  assign shw.limit = 1'b0;

  // failed groups, reported as each gets its final code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step.fail_valid <= 1'b0;
      step.fail_group <= '0;
    end else begin
      step.fail_valid <= 1'b0;
      if ((state == ST_FINAL) && writer_accept) begin
        step.fail_valid <= !ok[writer_group[GROUP_W-1:0]];
        step.fail_group <= writer_group;
      end
    end
  end

  assign step.busy = state inside {ST_COLLECT, ST_SEARCH, ST_DRAIN, ST_EVAL};

endmodule
