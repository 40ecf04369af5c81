module gly_upd
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 20,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6
) (
    input  logic                 clk,
    input  logic                 rst_n,
           gly_cfg_if.unit       cfg,
           gly_code_if.upd       code,
           gly_win_if.upd        win,
           gly_shw_if.dst        shw_seq,
           gly_shw_if.dst        shw_eye,
           gly_shw_if.dst        shw_lvl,
           gly_shw_if.dst        shw_trk,
           gly_shw_if.dst        shw_fw,
           gly_evt_if.upd        evt,
    output logic                 phyupd_req,
    output logic           [1:0] phyupd_type,
    input  logic                 phyupd_ack
);

  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int RE_W = RE_COARSE_W + FINE_W;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int SLOTS = RANKS * GROUPS;
  localparam int SOURCES = 5;
  localparam int CLASS_W = 3;
  localparam int LEVELS = (1 << CLASS_W) - 1;
  localparam int WIN_W = 10;

  localparam logic [CODE_W-1:0] CENTRE = CODE_W'(1) << (FINE_W + 1);
  localparam logic [VREF_W-1:0] VREF_RESET = VREF_W'(64);
  localparam logic [RE_W-1:0] LANE_MAX = RE_W'((1 << CODE_W) - 1);
  localparam logic [RE_W-1:0] RE_MAX = '1;
  localparam logic [RE_W-1:0] VREF_MAX = RE_W'((1 << VREF_W) - 1);
  localparam logic signed [RE_W:0] STEP_LIMIT = 2;

  // class k+1 starts above this distance
  localparam int LEVEL_FLOOR[LEVELS] = '{0, 1, 2, 4, 8, 16, 32};

  typedef struct packed {
    logic [GROUP_BITS-1:0][CODE_W-1:0] rd;
    logic [GROUP_BITS-1:0][CODE_W-1:0] wr;
    logic [RE_W-1:0]                   re;
    logic [CODE_W-1:0]                 wdqs;
    logic [VREF_W-1:0]                 vref;
  } group_codes_t;

  // step limit of every code, from the write that set its shadow value
  typedef struct packed {
    logic [GROUP_BITS-1:0] rd;
    logic [GROUP_BITS-1:0] wr;
    logic                  re;
    logic                  wdqs;
    logic                  vref;
  } group_limits_t;

  localparam group_codes_t RESET_CODES = '{
      rd: {GROUP_BITS{CENTRE}},
      wr: {GROUP_BITS{CENTRE}},
      re: '0,
      wdqs: CENTRE,
      vref: VREF_RESET
  };

  typedef struct packed {
    code_kind_e                       kind;
    logic [RANK_W-1:0]                rank;
    logic [4:0]                       group;
    logic [GROUP_BITS-1:0]            mask;
    logic [GROUP_BITS-1:0][SHW_W-1:0] value;
    logic                             limit;
  } shadow_write_t;

  typedef enum logic [1:0] {
    UPD_TRAINING = 2'd0,
    UPD_TRACKING = 2'd1,
    UPD_FIRMWARE = 2'd2
  } upd_type_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_APPLY,
    ST_SETTLE
  } state_e;

  function automatic logic [RE_W-1:0] clamp_value(input logic [SHW_W-1:0] raw,
                                                  input logic [RE_W-1:0] limit);
    if (raw[SHW_W-1]) return '0;
    if (raw[SHW_W-2:0] > {1'b0, limit}) return limit;
    return raw[RE_W-1:0];
  endfunction

  function automatic logic out_of_range(input logic [SHW_W-1:0] raw, input logic [RE_W-1:0] limit);
    return raw[SHW_W-1] || (raw[SHW_W-2:0] > {1'b0, limit});
  endfunction

  function automatic logic [LEVELS-1:0] error_level(input logic [RE_W-1:0] target,
                                                    input logic [RE_W-1:0] current);
    logic [  RE_W-1:0] distance;
    logic [LEVELS-1:0] level;
    distance = (target > current) ? target - current : current - target;
    for (int k = 0; k < LEVELS; k++) level[k] = distance > RE_W'(LEVEL_FLOOR[k]);
    return level;
  endfunction

  function automatic logic [CLASS_W-1:0] group_class(input group_codes_t target,
                                                     input group_codes_t current);
    logic [ LEVELS-1:0] level;
    logic [CLASS_W-1:0] result;
    level = error_level(target.re, current.re);
    level |= error_level(RE_W'(target.wdqs), RE_W'(current.wdqs));
    level |= error_level(RE_W'(target.vref), RE_W'(current.vref));
    for (int i = 0; i < GROUP_BITS; i++) begin
      level |= error_level(RE_W'(target.rd[i]), RE_W'(current.rd[i]));
      level |= error_level(RE_W'(target.wr[i]), RE_W'(current.wr[i]));
    end
    result = '0;
    for (int k = 0; k < LEVELS; k++) if (level[k]) result = CLASS_W'(k + 1);
    return result;
  endfunction

  // whole-code step, carry included
  function automatic logic [RE_W-1:0] step_toward(
      input logic [RE_W-1:0] current, input logic [RE_W-1:0] target, input logic limited);
    logic signed [RE_W:0] distance;
    distance = $signed({1'b0, target}) - $signed({1'b0, current});
    if (limited && distance > STEP_LIMIT) return current + RE_W'(STEP_LIMIT);
    if (limited && distance < -STEP_LIMIT) return current - RE_W'(STEP_LIMIT);
    return target;
  endfunction

  function automatic group_codes_t next_group(input group_codes_t current,
                                              input group_codes_t target,
                                              input group_limits_t limited);
    group_codes_t result;
    for (int i = 0; i < GROUP_BITS; i++) begin
      result.rd[i] = CODE_W'(step_toward(RE_W'(current.rd[i]), RE_W'(target.rd[i]),
                                         limited.rd[i]));
      result.wr[i] = CODE_W'(step_toward(RE_W'(current.wr[i]), RE_W'(target.wr[i]),
                                         limited.wr[i]));
    end
    result.re   = step_toward(current.re, target.re, limited.re);
    result.wdqs = CODE_W'(step_toward(RE_W'(current.wdqs), RE_W'(target.wdqs), limited.wdqs));
    result.vref = VREF_W'(step_toward(RE_W'(current.vref), RE_W'(target.vref), limited.vref));
    return result;
  endfunction

  group_codes_t [SLOTS-1:0] shadow_q;
  group_codes_t [SLOTS-1:0] active_q;
  logic [SLOTS-1:0][CLASS_W-1:0] class_q;

  shadow_write_t request[SOURCES];
  logic [SOURCES-1:0] request_valid;
  logic [SOURCES-1:0] grant;
  shadow_write_t granted;

  logic wq_valid;
  shadow_write_t wq;
  logic [SLOTS-1:0] wq_slot;
  logic [GROUP_BITS-1:0][RE_W-1:0] lane_value;
  logic [GROUP_BITS-1:0] lane_clip;
  logic [RE_W-1:0] re_value;
  logic [CODE_W-1:0] wdqs_value;
  logic [VREF_W-1:0] vref_value;
  logic wq_clip;
  logic clamp_q;
  logic [SLOTS-1:0] shadow_written_q;
  logic [SLOTS-1:0] active_written_q;
  group_limits_t [SLOTS-1:0] limit_q;
  logic [SLOTS-1:0] inflight;
  group_codes_t written_shadow;
  group_codes_t written_active;
  group_codes_t applied_shadow;
  group_codes_t applied_active_q;
  logic [CLASS_W-1:0] written_class;
  logic [CLASS_W-1:0] applied_class;

  logic [SLOTS-1:0] dirty_settled;
  logic [SLOTS-1:0] dirty_slot;
  logic dirty_settled_any;
  logic dirty_any;

  state_e state_q;
  upd_type_e type_q;
  logic req_q;
  logic [WIN_W-1:0] budget_q;
  logic [SLOTS-1:0] applied_q;
  logic done_q;
  logic answered_q;
  logic ack_drop_q;
  logic apply_pending_q;
  logic apply_done_q;
  logic hold_q;
  logic hold_next;
  logic raise;

  logic want_any;
  logic want;
  upd_type_e want_type;
  logic acknowledged;
  logic run_on;
  logic keep;
  logic granted_cycle;
  logic [SLOTS-1:0] pick_slot;
  logic [SLOTS-1:0] pick_after;
  logic [SLOTS-1:0] first_q;
  logic pick_found;
  logic pick_fire;
  logic advance;
  logic window_end;

  logic sel_valid_q;
  logic [SLOTS-1:0] sel_slot_q;
  group_codes_t selected_shadow;
  group_codes_t selected_active;
  group_codes_t next_codes;
  group_limits_t selected_limit;
  logic next_valid_q;
  logic [SLOTS-1:0] next_slot_q;
  group_codes_t next_codes_q;
  logic apply_we;

  // source arbitration, seq first and trk last
  // Firmware comes second, so a code-window write waits for one sequencer
  // burst of one item per group at most. The two never meet in use, because
  // the code window is refused while a step runs.
  assign request[0] = '{shw_seq.kind, shw_seq.rank, shw_seq.group, shw_seq.mask, shw_seq.value,
                        shw_seq.limit};
  assign request[1] = '{shw_fw.kind, shw_fw.rank, shw_fw.group, shw_fw.mask, shw_fw.value,
                        shw_fw.limit};
  assign request[2] = '{shw_eye.kind, shw_eye.rank, shw_eye.group, shw_eye.mask, shw_eye.value,
                        shw_eye.limit};
  assign request[3] = '{shw_lvl.kind, shw_lvl.rank, shw_lvl.group, shw_lvl.mask, shw_lvl.value,
                        shw_lvl.limit};
  assign request[4] = '{shw_trk.kind, shw_trk.rank, shw_trk.group, shw_trk.mask, shw_trk.value,
                        shw_trk.limit};

  assign request_valid = {shw_trk.valid, shw_lvl.valid, shw_eye.valid, shw_fw.valid, shw_seq.valid};
  assign grant = request_valid & (~request_valid + SOURCES'(1));

  assign shw_seq.ready = grant[0];
  assign shw_fw.ready = grant[1];
  assign shw_eye.ready = grant[2];
  assign shw_lvl.ready = grant[3];
  assign shw_trk.ready = grant[4];

  always_comb begin
    granted = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) granted = request[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) wq_valid <= 1'b0;
    else wq_valid <= |request_valid;
  end

  always_ff @(posedge clk) begin
    if (|request_valid) wq <= granted;
  end

  // shadow write clamp
  always_comb begin
    for (int i = 0; i < GROUP_BITS; i++) begin
      lane_value[i] = clamp_value(wq.value[i], LANE_MAX);
      lane_clip[i]  = out_of_range(wq.value[i], LANE_MAX);
    end
    re_value   = clamp_value(wq.value[0], RE_MAX);
    wdqs_value = CODE_W'(clamp_value(wq.value[0], LANE_MAX));
    vref_value = VREF_W'(clamp_value(wq.value[0], VREF_MAX));

    unique case (wq.kind)
      CODE_RD, CODE_WR: wq_clip = |(lane_clip & wq.mask);
      CODE_RE: wq_clip = wq.mask[0] && out_of_range(wq.value[0], RE_MAX);
      CODE_WDQS: wq_clip = wq.mask[0] && out_of_range(wq.value[0], LANE_MAX);
      CODE_VREF: wq_clip = wq.mask[0] && out_of_range(wq.value[0], VREF_MAX);
      default: wq_clip = 1'b0;
    endcase
  end

  // shadow array, each value with its step limit
  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int SLOT = r * GROUPS + g;

      assign wq_slot[SLOT] = wq_valid && (wq.rank == RANK_W'(r)) && (wq.group == 5'(g));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          shadow_q[SLOT] <= RESET_CODES;
          limit_q[SLOT]  <= '0;
        end else if (wq_slot[SLOT]) begin
          for (int i = 0; i < GROUP_BITS; i++) begin
            if (wq.mask[i] && wq.kind == CODE_RD) begin
              shadow_q[SLOT].rd[i] <= CODE_W'(lane_value[i]);
              limit_q[SLOT].rd[i]  <= wq.limit;
            end
            if (wq.mask[i] && wq.kind == CODE_WR) begin
              shadow_q[SLOT].wr[i] <= CODE_W'(lane_value[i]);
              limit_q[SLOT].wr[i]  <= wq.limit;
            end
          end
          if (wq.mask[0] && wq.kind == CODE_RE) begin
            shadow_q[SLOT].re <= re_value;
            limit_q[SLOT].re  <= wq.limit;
          end
          if (wq.mask[0] && wq.kind == CODE_WDQS) begin
            shadow_q[SLOT].wdqs <= wdqs_value;
            limit_q[SLOT].wdqs  <= wq.limit;
          end
          if (wq.mask[0] && wq.kind == CODE_VREF) begin
            shadow_q[SLOT].vref <= vref_value;
            limit_q[SLOT].vref  <= wq.limit;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clamp_q <= 1'b0;
      shadow_written_q <= '0;
    end else begin
      clamp_q <= wq_valid && wq_clip;
      shadow_written_q <= wq_slot;
    end
  end

  // error class per slot
  // A class is recomputed only in the cycle after its shadow entry is written
  // or its active entry is applied, from the arrays as they are then. That
  // keeps every class equal to the class of the arrays one cycle before. The
  // applied codes are kept in a register instead of a read of the active array.
  always_comb begin
    written_shadow = '0;
    written_active = '0;
    applied_shadow = '0;
    for (int s = 0; s < SLOTS; s++) begin
      written_shadow |= shadow_q[s] & {$bits(group_codes_t) {shadow_written_q[s]}};
      written_active |= active_q[s] & {$bits(group_codes_t) {shadow_written_q[s]}};
      applied_shadow |= shadow_q[s] & {$bits(group_codes_t) {active_written_q[s]}};
    end

    written_class = group_class(written_shadow, written_active);
    applied_class = group_class(applied_shadow, applied_active_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (shadow_written_q[s]) class_q[s] <= written_class;
        else if (active_written_q[s]) class_q[s] <= applied_class;
      end
    end
  end

  // dirty flags
  // A slot is also flagged while a shadow write is on its way into its class
  // register, and in the cycle after it is applied. The applied value was read
  // a cycle before the write, so a shadow write landing in between can leave
  // the class of that cycle reading clean.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      dirty_settled[s] = |class_q[s];
      dirty_slot[s] = dirty_settled[s] || wq_slot[s] || shadow_written_q[s] || active_written_q[s];
    end
    dirty_settled_any = |dirty_settled;
    dirty_any = |dirty_slot;
  end

  // window request
  // Cleanup withdraws every request, the firmware one included. A pause
  // withdraws only a request that has not been acknowledged.
  assign want_any = (win.req || win.tracking || apply_pending_q) && !win.withdraw;
  assign want = want_any && !win.pause;

  always_comb begin
    if (win.req) want_type = UPD_TRAINING;
    else if (win.tracking) want_type = UPD_TRACKING;
    else want_type = UPD_FIRMWARE;
  end

  // Once acknowledged, a tracking window or one with a firmware apply pending
  // runs to its end by the window rules, also when tracking stops meanwhile.
  assign acknowledged = (state_q == ST_APPLY) || ((state_q == ST_REQUEST) && phyupd_ack);
  assign run_on = acknowledged && !win.withdraw && ((type_q == UPD_TRACKING) || want_any);
  assign keep = want || run_on;
  assign granted_cycle = req_q && phyupd_ack && keep;

  // command hold
  // A training or firmware request rises only in the clock after the hold,
  // because the issue stage loads a new command one clock before it is
  // presented. The hold stays up while such a request does.
  assign raise = want && dirty_settled_any && !phyupd_ack
      && (want_type == UPD_TRACKING || hold_q);
  assign hold_next = req_q ? keep && type_q != UPD_TRACKING
      : want && state_q == ST_IDLE && dirty_settled_any && !phyupd_ack && want_type != UPD_TRACKING;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_q <= 1'b0;
    else hold_q <= hold_next;
  end

  gly_upd_pick #(
      .SLOTS  (SLOTS),
      .CLASS_W(CLASS_W)
  ) u_pick (
      .allow(~applied_q),
      .error_class(class_q),
      .first(first_q),
      .pick(pick_slot),
      .after(pick_after),
      .found(pick_found)
  );

  assign pick_fire = granted_cycle && pick_found && (budget_q != '0)
      && (state_q == ST_REQUEST || state_q == ST_APPLY);
  assign advance = granted_cycle && (state_q == ST_APPLY);

  // A window with budget left waits for the shadow writes that are not yet
  // in the class registers, so it never ends with one of its groups pending.
  assign inflight = (wq_slot | shadow_written_q) & ~applied_q;
  assign window_end = !pick_fire && !sel_valid_q && ((budget_q == '0) || (inflight == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      type_q <= UPD_TRAINING;
      req_q <= 1'b0;
      budget_q <= '0;
      applied_q <= '0;
      done_q <= 1'b0;
      answered_q <= 1'b0;
      ack_drop_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      ack_drop_q <= 1'b0;
      // Clear the answer on every shadow write, because a master may hold
      // win.req across positions and then needs a fresh done.
      if (!win.req || |request_valid) answered_q <= 1'b0;

      if (pick_fire) begin
        applied_q <= applied_q | pick_slot;
        budget_q  <= budget_q - WIN_W'(1);
      end

      unique case (state_q)
        ST_IDLE: begin
          if (raise) begin
            state_q <= ST_REQUEST;
            req_q <= 1'b1;
            type_q <= want_type;
            applied_q <= '0;
            // a WIN_LEN of 0 still applies one group, to keep windows making progress
            budget_q <= (cfg.win_len == '0) ? WIN_W'(1) : cfg.win_len;
          end else if (win.req && !dirty_any && !answered_q && !(|request_valid)) begin
            done_q <= 1'b1;
            answered_q <= 1'b1;
          end
        end

        ST_REQUEST: begin
          if (!keep) begin
            state_q <= ST_SETTLE;
            req_q   <= 1'b0;
          end else if (phyupd_ack) begin
            state_q <= ST_APPLY;
          end
        end

        ST_APPLY: begin
          if (!phyupd_ack) begin
            state_q <= ST_SETTLE;
            req_q <= 1'b0;
            ack_drop_q <= 1'b1;
          end else if (!keep || window_end) begin
            state_q <= ST_SETTLE;
            req_q   <= 1'b0;
          end
        end

        // one cycle for the class registers to see the last write
        ST_SETTLE: begin
          state_q <= ST_IDLE;
          done_q <= 1'b1;
          answered_q <= win.req && !(|request_valid);
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // firmware apply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
      apply_done_q <= 1'b0;
    end else begin
      apply_done_q <= 1'b0;
      if (cfg.apply) begin
        apply_pending_q <= 1'b1;
      end else if (apply_pending_q && state_q == ST_IDLE && !dirty_any) begin
        apply_pending_q <= 1'b0;
        apply_done_q <= 1'b1;
      end
    end
  end

  // pick stage
  // The pointer moves past every pick and is kept across windows, so slots of
  // one class take turns instead of the lowest index winning every window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_slot_q <= '0;
      first_q <= '1;
    end else begin
      sel_valid_q <= pick_fire;
      if (pick_fire) begin
        sel_slot_q <= pick_slot;
        first_q <= pick_after;
      end
    end
  end

  // next values of the picked group, one cycle ahead of the write
  always_comb begin
    selected_shadow = '0;
    selected_active = '0;
    selected_limit = '0;
    for (int s = 0; s < SLOTS; s++) begin
      selected_shadow = selected_shadow | (shadow_q[s] & {$bits(group_codes_t) {sel_slot_q[s]}});
      selected_active = selected_active | (active_q[s] & {$bits(group_codes_t) {sel_slot_q[s]}});
      selected_limit |= limit_q[s] & {$bits(group_limits_t) {sel_slot_q[s]}};
    end

    next_codes = next_group(selected_active, selected_shadow, selected_limit);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
    end else begin
      next_valid_q <= sel_valid_q && advance;
      next_slot_q  <= sel_slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid_q) next_codes_q <= next_codes;
  end

  // active array, written only while request and acknowledge are both high
  assign apply_we = next_valid_q && req_q && phyupd_ack;

  always_ff @(posedge clk) begin
    if (apply_we) applied_active_q <= next_codes_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= {SLOTS{RESET_CODES}};
      active_written_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (apply_we && next_slot_q[s]) active_q[s] <= next_codes_q;
      end
      active_written_q <= apply_we ? next_slot_q : '0;
    end
  end

  // outputs
  for (genvar r = 0; r < RANKS; r++) begin : g_code_rank
    for (genvar g = 0; g < GROUPS; g++) begin : g_code_group
      localparam int SLOT = r * GROUPS + g;

      assign code.rd[r][g*GROUP_BITS+:GROUP_BITS] = active_q[SLOT].rd;
      assign code.wr[r][g*GROUP_BITS+:GROUP_BITS] = active_q[SLOT].wr;
      assign code.re[r][g] = active_q[SLOT].re;
      assign code.wdqs[r][g] = active_q[SLOT].wdqs;
      assign code.vref[r][g] = active_q[SLOT].vref;
    end
  end

  assign code.dirty_any = dirty_any;
  assign code.hold = hold_q;

  // the request is low from the first cycle of reset
  assign phyupd_req = req_q && rst_n;
  assign phyupd_type = type_q;

  assign win.busy = req_q || (state_q != ST_IDLE);
  assign win.done = done_q;

  assign evt.dirty = dirty_any;
  assign evt.win_active = req_q;
  assign evt.ev_ack_drop = ack_drop_q;
  assign evt.ev_clamp = clamp_q;
  assign evt.ev_apply_done = apply_done_q;

endmodule
