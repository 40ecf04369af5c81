module gly_upd_bench
  import gly_pkg::*;
#(
    parameter int RANKS = 2,
    parameter int GROUPS = 4,
    parameter int GROUP_BITS = 4,
    parameter int FINE_W = 6,
    parameter int SEED = 1,
    parameter int BUSY_CYCLES = 20000
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  localparam int LANES = GROUPS * GROUP_BITS;
  localparam int CODE_W = COARSE_W + FINE_W;
  localparam int RE_W = RE_COARSE_W + FINE_W;
  localparam int SHW_W = RE_COARSE_W + FINE_W + 2;
  localparam int SLOTS = RANKS * GROUPS;
  localparam int PER_RANK = 2 * LANES + 3 * GROUPS;
  localparam int CODES = RANKS * PER_RANK;
  localparam int PER_SLOT = 2 * GROUP_BITS + 3;
  localparam int SOURCES = 5;
  localparam int SOURCE_FW = 4;
  // shadow port priority: sequencer, firmware, eye, leveling, tracking
  localparam int SOURCE_ORDER[SOURCES] = '{0, SOURCE_FW, 1, 2, 3};
  localparam int CENTRE = 1 << (FINE_W + 1);

  // checker timing allowances in cycles
  localparam int HIST = 8;
  localparam int LAG = 8;
  localparam int QUIET = 6;
  localparam int SETTLE_ACCEPT = 4;
  localparam int SETTLE_GRANT = 3;
  localparam int DONE_WAIT = 8;
  localparam int CLAMP_WAIT = 4;
  localparam int DONE_TIMEOUT = 4000;
  localparam int TRACK_REACH = 256;
  localparam int CLOSE_SLACK = 4;

  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int KIND_RE = 2;
  localparam int KIND_WDQS = 3;
  localparam int KIND_VREF = 4;

  typedef enum int {
    CTL_IDLE,
    CTL_WAIT,
    CTL_GRANT,
    CTL_RELEASE,
    CTL_DROPPED
  } ctl_state_e;

  typedef enum int {
    STYLE_RANDOM,
    STYLE_TRACK
  } style_e;

  string name;

  logic rst_n;
  logic ack;
  logic req;
  logic [1:0] req_type;
  logic master_req;
  logic master_tracking;
  logic master_withdraw;
  logic master_pause;
  logic apply_pulse;
  logic [9:0] win_len;

  logic src_valid[SOURCES];
  logic src_ready[SOURCES];
  code_kind_e src_kind[SOURCES];
  logic [RANK_W-1:0] src_rank[SOURCES];
  logic [4:0] src_group[SOURCES];
  logic [GROUP_BITS-1:0] src_mask[SOURCES];
  logic [GROUP_BITS-1:0][SHW_W-1:0] src_value[SOURCES];
  logic src_limit[SOURCES];

  gly_cfg_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) cfg ();

  gly_code_if #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) code ();

  gly_evt_if #(
      .RANKS (RANKS),
      .GROUPS(GROUPS)
  ) evt ();

  gly_win_if win ();

  gly_shw_if #(
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) shw[SOURCES] ();

  assign cfg.apply = apply_pulse;
  assign cfg.win_len = win_len;
  assign win.req = master_req;
  assign win.tracking = master_tracking;
  assign win.withdraw = master_withdraw;
  assign win.pause = master_pause;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign shw[s].valid = src_valid[s];
    assign shw[s].kind  = src_kind[s];
    assign shw[s].rank  = src_rank[s];
    assign shw[s].group = src_group[s];
    assign shw[s].mask  = src_mask[s];
    assign shw[s].value = src_value[s];
    assign shw[s].limit = src_limit[s];
    assign src_ready[s] = shw[s].ready;
  end

  gly_upd #(
      .RANKS(RANKS),
      .GROUPS(GROUPS),
      .GROUP_BITS(GROUP_BITS),
      .FINE_W(FINE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .code(code.upd),
      .win(win.upd),
      .shw_seq(shw[0].dst),
      .shw_eye(shw[1].dst),
      .shw_lvl(shw[2].dst),
      .shw_trk(shw[3].dst),
      .shw_fw(shw[4].dst),
      .evt(evt.upd),
      .phyupd_req(req),
      .phyupd_type(req_type),
      .phyupd_ack(ack)
  );

  // random numbers
  int unsigned rng_state;

  function automatic int rnd(int range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return int'(rng_state % unsigned'(range));
  endfunction

  // code map
  int code_kind[CODES];
  int code_slot[CODES];
  int slot_code[SLOTS] [PER_SLOT];

  function automatic int code_index(int rank, int kind, int element);
    int base;
    case (kind)
      KIND_RD:   base = 0;
      KIND_WR:   base = LANES;
      KIND_RE:   base = 2 * LANES;
      KIND_WDQS: base = 2 * LANES + GROUPS;
      default:   base = 2 * LANES + 2 * GROUPS;
    endcase
    return rank * PER_RANK + base + element;
  endfunction

  function automatic int kind_limit(int kind);
    case (kind)
      KIND_RE:   return (1 << RE_W) - 1;
      KIND_VREF: return (1 << VREF_W) - 1;
      default:   return (1 << CODE_W) - 1;
    endcase
  endfunction

  function automatic int kind_reset(int kind);
    case (kind)
      KIND_RE:   return 0;
      KIND_VREF: return 64;
      default:   return CENTRE;
    endcase
  endfunction

  function automatic void build_map();
    int fill[SLOTS];
    for (int s = 0; s < SLOTS; s++) fill[s] = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int kind = 0; kind < 5; kind++) begin
        for (int e = 0; e < ((kind <= KIND_WR) ? LANES : GROUPS); e++) begin
          int c = code_index(r, kind, e);
          int s = r * GROUPS + ((kind <= KIND_WR) ? e / GROUP_BITS : e);
          code_kind[c] = kind;
          code_slot[c] = s;
          slot_code[s][fill[s]] = c;
          fill[s]++;
        end
      end
    end
  endfunction

  // reference model
  int shadow_m[CODES];
  int active_m[CODES];
  int obs[CODES];
  int hist_value[CODES][HIST];
  int hist_until[CODES][HIST];
  int hist_next[CODES];
  int clamp_queue[$];

  // step limit per code, with the cycle of its last change
  bit limit_m[CODES];
  int limit_changed[CODES];
  int slot_written[SLOTS];
  // A write that makes a pending slot clean can meet the slot's pick, which
  // then spends budget without a visible change.
  int last_restore;

  int cycle;
  bit prev_rst_n;
  int last_accept;
  int last_grant;
  bit prev_req;
  bit prev_hold;
  bit prev_ack;
  bit prev_want;
  bit prev_keep;
  bit prev_master_pause;
  bit prev_master_req;
  bit prev_master_tracking;
  int prev_win_len;
  bit apply_pending;
  bit ack_low_seen;
  bit granted;
  int done_due;

  int window_start;
  int window_type;
  int window_count;
  int window_limit;
  bit window_applied[SLOTS];

  bit seen_done;
  bit seen_dirty_any;
  bit seen_settled;

  // round-robin pointer, lost after anything that can cancel a pick in flight
  int rr_next;
  bit rr_known;
  int rr_hold;

  // windows between applications of the slots under the rotation test
  bit rot_on;
  bit rot_slot[SLOTS];
  int rot_last[SLOTS];
  int rot_bound;
  int rot_windows;

  // coverage of the checks
  int windows;
  int applications;
  int tracking_applications;
  int limited_applications;
  int late_closes;
  int withdraw_holds;
  int run_ons;
  int pause_holds;
  int order_checks;
  int rotations;
  int bound_checks;
  int clamps;
  int ack_drops;
  int withdrawals;
  int apply_dones;
  int fw_overtakes;
  int dones;
  int accepts;

  // stimulus controls
  int src_rate[SOURCES];
  style_e style;
  int clamp_percent;
  int restore_percent;
  int drop_permille;
  bit ctl_stall;
  ctl_state_e ctl_state;
  int ctl_count;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", name, cycle, message);
  endfunction

  function automatic int distance_class(int distance);
    if (distance == 0) return 0;
    if (distance == 1) return 1;
    if (distance == 2) return 2;
    if (distance <= 4) return 3;
    if (distance <= 8) return 4;
    if (distance <= 16) return 5;
    if (distance <= 32) return 6;
    return 7;
  endfunction

  function automatic int slot_class(int slot);
    int result = 0;
    for (int j = 0; j < PER_SLOT; j++) begin
      int c = slot_code[slot][j];
      int distance = shadow_m[c] - active_m[c];
      if (distance < 0) distance = -distance;
      if (distance_class(distance) > result) result = distance_class(distance);
    end
    return result;
  endfunction

  function automatic int step_model(int current, int target, bit limited);
    if (!limited) return target;
    if (target > current + 2) return current + 2;
    if (target < current - 2) return current - 2;
    return target;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < CODES; c++) begin
      shadow_m[c]  = kind_reset(code_kind[c]);
      active_m[c]  = shadow_m[c];
      hist_next[c] = 0;
      for (int k = 0; k < HIST; k++) hist_until[c][k] = -1000000;
    end
    clamp_queue.delete();
    for (int c = 0; c < CODES; c++) begin
      limit_m[c] = 0;
      limit_changed[c] = -1000000;
    end
    for (int s = 0; s < SLOTS; s++) slot_written[s] = -1000000;
    last_restore = -1000000;
    apply_pending = 0;
    ack_low_seen = 1;
    granted = 0;
    done_due = 0;
    window_type = 0;
    window_count = 0;
    window_limit = 1;
    for (int s = 0; s < SLOTS; s++) window_applied[s] = 0;
    rr_next  = 0;
    rr_known = 1;
    rr_hold  = 0;
    rot_on   = 0;
  endfunction

  function automatic void pointer_lost();
    rr_known = 0;
    rr_hold  = cycle + LAG;
  endfunction

  function automatic void shadow_set(int c, int value);
    hist_value[c][hist_next[c]] = shadow_m[c];
    hist_until[c][hist_next[c]] = cycle;
    hist_next[c] = (hist_next[c] + 1) % HIST;
    shadow_m[c] = value;
  endfunction

  // an applied value must come from a recent shadow value
  function automatic bit legal_value(int c, int current, int value, bit limited);
    if (value == step_model(current, shadow_m[c], limited)) return 1;
    for (int k = 0; k < HIST; k++) begin
      if (hist_until[c][k] >= cycle - LAG && value == step_model(
              current, hist_value[c][k], limited
          ))
        return 1;
    end
    return 0;
  endfunction

  // the limit of the code, or either one shortly after it changed
  function automatic bit legal_step(int c, int current, int value);
    if (legal_value(c, current, value, limit_m[c])) return 1;
    if (limit_changed[c] >= cycle - LAG) return legal_value(c, current, value, !limit_m[c]);
    return 0;
  endfunction

  function automatic void limit_set(int c, bit value);
    if (limit_m[c] != value) limit_changed[c] = cycle;
    limit_m[c] = value;
  endfunction

  // largest class first, ties in turn from the pointer
  function automatic int best_slot(int from);
    int best = -1;
    int best_class = 0;
    for (int k = 0; k < SLOTS; k++) begin
      int s = (from + k) % SLOTS;
      if (!window_applied[s] && slot_class(s) > best_class) begin
        best_class = slot_class(s);
        best = s;
      end
    end
    return best;
  endfunction

  function automatic void observe();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        obs[code_index(r, KIND_RD, l)] = int'(code.rd[r][l]);
        obs[code_index(r, KIND_WR, l)] = int'(code.wr[r][l]);
      end
      for (int g = 0; g < GROUPS; g++) begin
        obs[code_index(r, KIND_RE, g)]   = int'(code.re[r][g]);
        obs[code_index(r, KIND_WDQS, g)] = int'(code.wdqs[r][g]);
        obs[code_index(r, KIND_VREF, g)] = int'(code.vref[r][g]);
      end
    end
  endfunction

  function automatic void model_write(int s);
    int kind = int'(src_kind[s]);
    int rank = int'(src_rank[s]);
    int group = int'(src_group[s]);
    bit clip = 0;
    int class_before = (rank < RANKS && group < GROUPS) ? slot_class(rank * GROUPS + group) : 0;
    for (int i = 0; i < GROUP_BITS; i++) begin
      int value = int'($signed(src_value[s][i]));
      int c;
      if (!src_mask[s][i]) continue;
      if (kind > KIND_WR && i > 0) continue;
      c = (kind <= KIND_WR) ? code_index(rank, kind, group * GROUP_BITS + i) :
          code_index(rank, kind, group);
      if (value < 0) begin
        value = 0;
        clip  = 1;
      end else if (value > kind_limit(kind)) begin
        value = kind_limit(kind);
        clip  = 1;
      end
      shadow_set(c, value);
      limit_set(c, src_limit[s]);
    end
    if (clip) clamp_queue.push_back(cycle);
    if (rank < RANKS && group < GROUPS) begin
      slot_written[rank*GROUPS+group] = cycle;
      if (class_before != 0 && slot_class(rank * GROUPS + group) == 0) last_restore = cycle;
    end
  endfunction

  // checks on the values of the cycle just ended
  function automatic void monitor();
    bit slot_changed[SLOTS];
    int changed_slot = -1;
    int changed_count = 0;
    bit tracking;
    bit pending_now;
    bit want_any_now;
    bit want_now;
    bit keep_now;
    bit model_dirty;
    bit settled;
    int lower_valid;
    int others_valid;

    observe();
    if (rst_n) prev_rst_n = 1;

    if (!rst_n) begin
      if (!prev_rst_n && req) fail("phyupd_req high in reset");
      for (int c = 0; c < CODES && !prev_rst_n; c++) begin
        if (obs[c] != kind_reset(code_kind[c])) begin
          fail($sformatf("code %0d is %0d in reset", c, obs[c]));
          break;
        end
      end
      prev_rst_n = 0;
      model_reset();
      prev_req = 0;
      prev_hold = 0;
      prev_ack = ack;
      prev_want = 0;
      prev_keep = 0;
      prev_master_pause = 0;
      prev_master_req = 0;
      prev_master_tracking = 0;
      prev_win_len = int'(win_len);
      last_accept = cycle;
      last_grant = cycle;
      return;
    end

    // active codes
    tracking = (window_type == 1);
    for (int s = 0; s < SLOTS; s++) slot_changed[s] = 0;
    for (int c = 0; c < CODES; c++) begin
      if (obs[c] == active_m[c]) continue;
      if (!(prev_req && prev_ack)) fail($sformatf("code %0d changed outside a granted cycle", c));
      if (!legal_step(c, active_m[c], obs[c])) begin
        fail($sformatf(
             "code %0d moved %0d -> %0d, shadow %0d, limit %0d",
             c,
             active_m[c],
             obs[c],
             shadow_m[c],
             limit_m[c]
             ));
      end
      if (limit_m[c] && limit_changed[c] < cycle - LAG
          && (obs[c] - active_m[c] > 2 || active_m[c] - obs[c] > 2)) begin
        fail($sformatf("limited code %0d moved more than two steps", c));
      end
      if (!slot_changed[code_slot[c]]) begin
        slot_changed[code_slot[c]] = 1;
        changed_slot = code_slot[c];
        changed_count++;
      end
    end

    if (changed_count > 1) fail($sformatf("%0d groups applied in one cycle", changed_count));

    if (changed_count == 1) begin
      applications++;
      if (tracking) tracking_applications++;
      for (int j = 0; j < PER_SLOT; j++) begin
        if (limit_m[slot_code[changed_slot][j]]) begin
          limited_applications++;
          break;
        end
      end
      if (window_applied[changed_slot]) begin
        fail($sformatf("group %0d applied twice in one window", changed_slot));
      end
      if (last_accept < window_start - QUIET) begin
        int expected = best_slot(rr_known ? rr_next : 0);
        int expected_class = (expected >= 0) ? slot_class(expected) : 0;
        int changed_class = slot_class(changed_slot);
        bit in_order = rr_known ? (expected == changed_slot) : (changed_class == expected_class);
        if (!in_order) begin
          fail($sformatf(
               "applied group %0d (class %0d), expected %0d (class %0d), pointer %0d known %0b",
               changed_slot,
               changed_class,
               expected,
               expected_class,
               rr_next,
               rr_known
               ));
        end else begin
          order_checks++;
          if (rr_known && expected != best_slot(0)) rotations++;
        end
        for (int j = 0; j < PER_SLOT; j++) begin
          int c = slot_code[changed_slot][j];
          if (obs[c] != step_model(active_m[c], shadow_m[c], limit_m[c])) begin
            fail($sformatf(
                 "code %0d of group %0d is %0d, expected %0d",
                 c,
                 changed_slot,
                 obs[c],
                 step_model(
                     active_m[c], shadow_m[c], limit_m[c]
                 )
                 ));
          end
        end
      end
      if (rr_known || cycle >= rr_hold) begin
        rr_next  = (changed_slot + 1) % SLOTS;
        rr_known = 1;
      end
      if (rot_on) rot_last[changed_slot] = windows;
      window_applied[changed_slot] = 1;
      window_count++;
      if (window_count > window_limit) fail("window longer than WIN_LEN");
    end
    if (prev_req && prev_ack) last_grant = cycle;

    for (int c = 0; c < CODES; c++) active_m[c] = obs[c];

    // pending firmware apply as the block holds it in this cycle
    pending_now = apply_pending && !evt.ev_apply_done;
    if (evt.ev_apply_done) begin
      if (!apply_pending) fail("apply done without a pending apply");
      apply_dones++;
    end
    apply_pending = pending_now || apply_pulse;
    want_any_now = (master_req || master_tracking || pending_now) && !master_withdraw;
    want_now = want_any_now && !master_pause;
    // an acknowledged window of tracking, or of a firmware apply under a pause, runs on
    keep_now = want_now || (req && ack && !master_withdraw && (window_type == 1 || want_any_now));

    // handshake
    if (evt.ev_ack_drop) pointer_lost();

    if (prev_req && !prev_ack && granted) begin
      if (req) fail("request still high after the acknowledge dropped");
      if (!evt.ev_ack_drop) fail("no ack-drop event");
      else ack_drops++;
    end else if (evt.ev_ack_drop) begin
      fail("ack-drop event without a dropped acknowledge");
    end

    if (prev_req && !prev_keep) begin
      pointer_lost();
      if (req) fail("request not withdrawn");
      else if (!prev_ack) withdrawals++;
    end
    if (prev_req && !prev_want && prev_keep && req) run_ons++;

    // a paused master sees no hold without a request
    if (prev_master_pause && !prev_req && code.hold) fail("command hold while paused");

    // the command port sees the hold one clock ahead of the request
    if (req && req_type != 2'd1 && !prev_hold) begin
      fail($sformatf("phyupd_type %0d requested without the command hold a clock before",
                     req_type));
    end

    if (req && !prev_req) begin
      int expected_type = prev_master_req ? 0 : (prev_master_tracking ? 1 : 2);
      if (!ack_low_seen) fail("request raised before the acknowledge was low for a cycle");
      if (!prev_want) fail("request raised without a request source");
      if (int'(req_type) != expected_type) begin
        fail($sformatf("phyupd_type %0d, expected %0d", req_type, expected_type));
      end
      window_start = cycle;
      window_type  = int'(req_type);
      window_count = 0;
      window_limit = (prev_win_len == 0) ? 1 : prev_win_len;
      for (int s = 0; s < SLOTS; s++) window_applied[s] = 0;
      granted = 0;
      windows++;
      if (last_accept >= cycle - QUIET) pointer_lost();

      // every slot under test was applied in the last rot_bound windows
      if (rot_on) begin
        rot_windows++;
        for (int s = 0; s < SLOTS; s++) begin
          if (!rot_slot[s]) continue;
          if (windows - 1 - rot_last[s] >= rot_bound) begin
            fail($sformatf("group %0d not applied in %0d windows", s, windows - 1 - rot_last[s]));
            rot_last[s] = windows - 1;
          end else if (rot_windows > rot_bound) begin
            bound_checks++;
          end
        end
      end
    end

    // a window with budget left ends with no group pending that it has not applied
    if (prev_req && !req && granted && prev_ack && (prev_want ? want_now : prev_keep)
        && window_count < window_limit && last_restore < window_start - LAG) begin
      late_closes++;
      for (int s = 0; s < SLOTS; s++) begin
        if (!window_applied[s] && slot_class(s) != 0 && slot_written[s] < cycle - CLOSE_SLACK) begin
          fail($sformatf("window ended with group %0d pending, %0d of %0d applied", s,
                         window_count, window_limit));
          break;
        end
      end
    end

    if (prev_req && !req) begin
      done_due = cycle + DONE_WAIT;
      ack_low_seen = 0;
    end
    if (!req && !ack) ack_low_seen = 1;
    if (req && ack) granted = 1;

    if (win.done) begin
      if (done_due == 0 && code.dirty_any) fail("done without a window while a code is pending");
      dones++;
      done_due = 0;
    end else if (done_due != 0 && cycle >= done_due) begin
      fail("no done after the window ended");
      done_due = 0;
    end

    if (req && !win.busy) fail("busy low while requesting");
    if (evt.win_active != req) fail("win_active differs from phyupd_req");
    if (evt.dirty != code.dirty_any) fail("evt.dirty differs from dirty_any");

    // dirty flag, conservative always and exact once settled
    settled = (cycle - last_accept >= SETTLE_ACCEPT) && (cycle - last_grant >= SETTLE_GRANT);
    model_dirty = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        bit slot_dirty = slot_class(r * GROUPS + g) != 0;
        model_dirty |= slot_dirty;
      end
    end
    if (model_dirty && !code.dirty_any) fail("dirty_any low while a code is pending");
    if (settled && !model_dirty && code.dirty_any) fail("dirty_any high with nothing pending");

    // clamp events
    if (evt.ev_clamp) begin
      if (clamp_queue.size() > 0 && clamp_queue[0] >= cycle - CLAMP_WAIT) begin
        void'(clamp_queue.pop_front());
        clamps++;
      end else begin
        fail("clamp event without an out-of-range write");
      end
    end
    while (clamp_queue.size() > 0 && clamp_queue[0] < cycle - CLAMP_WAIT) begin
      fail("out-of-range write without a clamp event");
      void'(clamp_queue.pop_front());
    end

    // shadow writes accepted at this edge
    others_valid = 0;
    for (int s = 0; s < SOURCES; s++) begin
      if (s != SOURCE_FW && src_valid[s]) others_valid++;
    end
    if (src_valid[SOURCE_FW] && src_ready[SOURCE_FW] && others_valid != 0) fw_overtakes++;
    lower_valid = 0;
    for (int n = 0; n < SOURCES; n++) begin
      int s = SOURCE_ORDER[n];
      bit expected_ready = src_valid[s] && (lower_valid == 0);
      if (src_ready[s] != expected_ready)
        fail($sformatf("ready of source %0d is %0b", s, src_ready[s]));
      if (src_valid[s]) lower_valid++;
      if (src_valid[s] && src_ready[s]) begin
        model_write(s);
        last_accept = cycle;
        accepts++;
        if (req || prev_req) pointer_lost();
      end
    end

    seen_done = win.done;
    seen_dirty_any = code.dirty_any;
    seen_settled = settled && !req && !ack;

    prev_req = req;
    prev_hold = code.hold;
    prev_ack = ack;
    prev_want = want_now;
    prev_keep = keep_now;
    prev_master_pause = master_pause;
    prev_master_req = master_req;
    prev_master_tracking = master_tracking;
    prev_win_len = int'(win_len);
  endfunction

  // stimulus
  function automatic int near_value(int kind, int current);
    int limit = kind_limit(kind);
    int value;
    // A tracking clamp leaves past the nearer end and only from near it, because
    // tracking windows close two steps of the distance at a time.
    if (rnd(100) < clamp_percent) begin
      if (style != STYLE_TRACK) return (rnd(2) != 0) ? -1 - rnd(100) : limit + 1 + rnd(100);
      if (current <= TRACK_REACH) return -1 - rnd(100);
      if (limit - current <= TRACK_REACH) return limit + 1 + rnd(100);
    end
    if (style == STYLE_TRACK) begin
      value = current + (rnd(20) == 0 ? rnd(81) - 40 : rnd(9) - 4);
    end else begin
      case (rnd(
          4
      ))
        0: value = rnd(limit + 1);
        1: value = current + rnd(81) - 40;
        default: value = current + rnd(13) - 6;
      endcase
    end
    if (value < 0) value = 0;
    if (value > limit) value = limit;
    return value;
  endfunction

  function automatic void new_write(int s);
    int kind;
    int rank = rnd(RANKS);
    int group = rnd(GROUPS);
    bit restore = rnd(100) < restore_percent;
    if (style == STYLE_TRACK) kind = (rnd(4) != 0) ? rnd(2) : rnd(5);
    else kind = rnd(5);
    src_kind[s]  = code_kind_e'(kind);
    src_rank[s]  = RANK_W'(rank);
    src_group[s] = 5'(group);
    src_limit[s] = (s == 3) && (style == STYLE_TRACK);
    src_mask[s]  = (restore || rnd(3) == 0) ? '1 : GROUP_BITS'(rnd(1 << GROUP_BITS));
    if (src_mask[s] == '0) src_mask[s][rnd(GROUP_BITS)] = 1'b1;
    for (int i = 0; i < GROUP_BITS; i++) begin
      int c = (kind <= KIND_WR) ? code_index(
          rank, kind, group * GROUP_BITS + i
      ) : code_index(
          rank, kind, group
      );
      src_value[s][i] = SHW_W'(restore ? active_m[c] : near_value(kind, shadow_m[c]));
    end
    src_valid[s] = 1;
  endfunction

  function automatic int grant_delay();
    case (rnd(
        10
    ))
      0: return 20 + rnd(50);
      1, 2, 3: return 4 + rnd(16);
      default: return rnd(4);
    endcase
  endfunction

  function automatic void drive();
    for (int s = 0; s < SOURCES; s++) begin
      if (src_valid[s] && src_ready[s]) src_valid[s] = 0;
      if (!src_valid[s] && src_rate[s] > 0 && rnd(100) < src_rate[s]) new_write(s);
    end

    // controller stub
    case (ctl_state)
      CTL_IDLE: begin
        if (req && !ctl_stall) begin
          ctl_count = grant_delay();
          ctl_state = CTL_WAIT;
        end
      end
      CTL_WAIT: begin
        if (!req) begin
          ctl_state = CTL_IDLE;
        end else if (ctl_count == 0) begin
          ack = 1;
          ctl_state = CTL_GRANT;
        end else begin
          ctl_count--;
        end
      end
      CTL_GRANT: begin
        if (!req) begin
          ctl_count = rnd(4);
          ctl_state = CTL_RELEASE;
        end else if (rnd(1000) < drop_permille) begin
          ack = 0;
          ctl_state = CTL_DROPPED;
        end
      end
      CTL_RELEASE: begin
        if (ctl_count == 0) begin
          ack = 0;
          ctl_state = CTL_IDLE;
        end else begin
          ctl_count--;
        end
      end
      default: begin
        if (!req) ctl_state = CTL_IDLE;
      end
    endcase
  endfunction

  event ticked;

  // sample before the edge updates the block, drive half a cycle later
  always @(posedge clk) begin
    cycle++;
    monitor();
  end

  always @(negedge clk) begin
    apply_pulse = 0;
    drive();
    ->ticked;
  end

  task automatic tick();
    @(ticked);
  endtask

  task automatic sources_off();
    for (int s = 0; s < SOURCES; s++) src_rate[s] = 0;
    for (
        int t = 0; src_valid[0] || src_valid[1] || src_valid[2] || src_valid[3] || src_valid[4]; t++
    ) begin
      if (t == DONE_TIMEOUT) begin
        fail("shadow write never accepted");
        break;
      end
      tick();
    end
  endtask

  task automatic write_now(int s, int kind, int rank, int group, logic [GROUP_BITS-1:0] mask,
                           int value);
    src_kind[s]  = code_kind_e'(kind);
    src_rank[s]  = RANK_W'(rank);
    src_group[s] = 5'(group);
    src_limit[s] = s == 3;
    src_mask[s]  = mask;
    for (int i = 0; i < GROUP_BITS; i++) src_value[s][i] = SHW_W'(value + i);
    src_valid[s] = 1;
    sources_off();
  endtask

  task automatic wait_done(int start);
    for (int t = 0; t < DONE_TIMEOUT && dones == start; t++) tick();
    if (dones == start) fail("win.done never came");
  endtask

  // one request from the training master, answered by win.done
  task automatic train_once(int withdraw_permille, output bit got_done);
    got_done   = 0;
    master_req = 1;
    for (int t = 0; t < DONE_TIMEOUT && !got_done; t++) begin
      tick();
      got_done = seen_done;
      if (!got_done && rnd(1000) < withdraw_permille) begin
        master_req = 0;
        repeat (1 + rnd(3)) tick();
        master_req = 1;
      end
    end
    if (!got_done) fail("win.done never came");
    if (rnd(2) == 0) begin
      master_req = 0;
      tick();
    end
  endtask

  task automatic train_until_clean(int withdraw_permille);
    bit got_done;
    for (int rounds = 0; rounds <= 2000; rounds++) begin
      train_once(withdraw_permille, got_done);
      if (!got_done || !seen_dirty_any) begin
        master_req = 0;
        tick();
        return;
      end
    end
    fail("training windows never cleared the shadow");
  endtask

  task automatic wait_clean(int timeout);
    for (int t = 0; t < timeout; t++) begin
      tick();
      if (seen_settled && !seen_dirty_any) return;
    end
    fail("shadow never matched the active codes");
  endtask

  task automatic apply_and_wait();
    int start = apply_dones;
    apply_pulse = 1;
    for (int t = 0; t < DONE_TIMEOUT; t++) begin
      tick();
      if (apply_dones != start) return;
    end
    fail("apply done never came");
  endtask

  // clamps from the firmware port, then one firmware apply
  task automatic test_clamp();
    for (int kind = 0; kind < 5; kind++) begin
      write_now(4, kind, rnd(RANKS), rnd(GROUPS), '1, -5);
      write_now(4, kind, rnd(RANKS), rnd(GROUPS), '1, kind_limit(kind) + 3);
      write_now(4, kind, rnd(RANKS), rnd(GROUPS), '1, kind_limit(kind) - GROUP_BITS + 1);
    end
    repeat (8) tick();
    apply_and_wait();
    repeat (4) tick();
    apply_and_wait();
  endtask

  // distinct error classes in a quiet shadow, applied in training or tracking windows
  task automatic test_order(bit tracking);
    int offsets[10] = '{1, 2, 3, 5, 9, 17, 33, 40, 4, 2};
    int source = tracking ? 3 : 0;
    for (int n = 0; n < 12; n++) begin
      int slot = rnd(SLOTS);
      int kind = rnd(5);
      int rank = slot / GROUPS;
      int group = slot % GROUPS;
      int c = (kind <= KIND_WR) ? code_index(
          rank, kind, group * GROUP_BITS
      ) : code_index(
          rank, kind, group
      );
      int target = active_m[c] + ((rnd(2) != 0) ? offsets[rnd(10)] : -offsets[rnd(10)]);
      if (target < 0 || target > kind_limit(kind)) target = active_m[c] - (target - active_m[c]);
      src_kind[source] = code_kind_e'(kind);
      src_rank[source] = RANK_W'(rank);
      src_group[source] = 5'(group);
      src_mask[source] = GROUP_BITS'(1);
      src_value[source][0] = SHW_W'(target);
      src_limit[source] = tracking;
      src_valid[source] = 1;
      sources_off();
    end
    repeat (QUIET + 4) tick();
    if (tracking) begin
      master_tracking = 1;
      wait_clean(DONE_TIMEOUT * 4);
      master_tracking = 0;
      tick();
    end else begin
      train_until_clean(0);
    end
  endtask

  // every element of one kind of a group set to its active value plus delta
  task automatic write_group(int s, int kind, int rank, int group, int delta);
    src_kind[s]  = code_kind_e'(kind);
    src_rank[s]  = RANK_W'(rank);
    src_group[s] = 5'(group);
    src_limit[s] = s == 3;
    src_mask[s]  = '1;
    for (int i = 0; i < GROUP_BITS; i++) begin
      int c = (kind <= KIND_WR) ? code_index(
          rank, kind, group * GROUP_BITS + i
      ) : code_index(
          rank, kind, group
      );
      int value = active_m[c] + delta;
      if (value > kind_limit(kind)) value = active_m[c] - delta;
      src_value[s][i] = SHW_W'(value);
    end
    src_valid[s] = 1;
  endtask

  // a group restored to its active value while its application is in flight
  task automatic test_race();
    for (int k = 0; k < 5; k++) begin
      int start;
      int rank = rnd(RANKS);
      int group = rnd(GROUPS);
      int kind = rnd(5);
      write_group(0, kind, rank, group, 3 + rnd(30));
      sources_off();
      repeat (QUIET) tick();
      start = dones;
      master_req = 1;
      for (int t = 0; t < 200 && !ack; t++) tick();
      repeat (k) tick();
      write_group(1, kind, rank, group, 0);
      wait_done(start);
      master_req = 0;
      sources_off();
      train_until_clean(0);
    end
  endtask

  // distinct slots, each left pending by a tracking write of one kind
  task automatic pend_slots(int count, int kind, int offset, int spread, output bit chosen[SLOTS]);
    int picked = 0;
    for (int s = 0; s < SLOTS; s++) chosen[s] = 0;
    while (picked < count) begin
      int s = rnd(SLOTS);
      if (!chosen[s]) begin
        chosen[s] = 1;
        picked++;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!chosen[s]) continue;
      write_group(3, kind, s / GROUPS, s % GROUPS, offset + rnd(spread));
      sources_off();
    end
  endtask

  // Slots of one class in tracking windows, mostly shorter than their number.
  // Their errors stay in the top class for the whole test.
  task automatic test_rotation();
    int count = 2 + rnd(SLOTS - 1);
    int length = 1 + rnd(count);
    train_until_clean(0);
    pend_slots(count, KIND_RE, 200, 50, rot_slot);
    win_len = 10'(length);
    drop_permille = 0;
    repeat (QUIET + 4) tick();

    rot_bound   = (count + length - 1) / length;
    rot_windows = 0;
    for (int s = 0; s < SLOTS; s++) rot_last[s] = windows;
    rot_on = 1;
    master_tracking = 1;
    for (int t = 0; rot_windows < 3 * rot_bound + 2; t++) begin
      if (t == DONE_TIMEOUT * 100) begin
        fail("rotation test made no progress");
        break;
      end
      tick();
    end
    rot_on = 0;
    master_tracking = 0;
    tick();
    win_len = 10'd64;
    train_until_clean(0);
  endtask

  // request withdrawn before and during grants
  task automatic test_withdraw();
    ctl_stall = 1;
    for (int n = 0; n < 4; n++) begin
      write_now(1, KIND_VREF, rnd(RANKS), rnd(GROUPS), '1, 10 + rnd(100));
      if (n % 2 == 0) master_req = 1;
      else master_tracking = 1;
      for (int t = 0; t < 200 && !req; t++) tick();
      if (!req) fail("no request for a dirty shadow");
      repeat (2 + rnd(10)) tick();
      master_req = 0;
      master_tracking = 0;
      repeat (DONE_WAIT + 2) tick();
    end
    ctl_stall = 0;
    train_until_clean(0);
  endtask

  // A firmware request that is not granted is withdrawn by the master, or by
  // a pause while tracking stops, and raised again once released.
  task automatic test_fw_withdraw(bit by_pause);
    for (int n = 0; n < 4; n++) begin
      int start = apply_dones;
      write_now(4, KIND_VREF, rnd(RANKS), rnd(GROUPS), '1, 10 + rnd(100));
      ctl_stall = 1;
      apply_pulse = 1;
      for (int t = 0; t < 200 && !req; t++) tick();
      if (!req || req_type != 2'd2) fail("no request for a firmware apply");
      master_tracking = by_pause;
      repeat (1 + rnd(8)) tick();
      master_tracking = 0;
      master_withdraw = !by_pause;
      master_pause = by_pause;
      repeat (2) tick();
      if (req) fail("firmware request not withdrawn");
      for (int t = 0; t < 50; t++) begin
        tick();
        if (req) fail("request raised while withdrawn");
      end
      if (!code.dirty_any) fail("withdrawn codes no longer pending");
      if (apply_dones != start) fail("apply done while withdrawn");
      if (by_pause) pause_holds++;
      else withdraw_holds++;
      master_withdraw = 0;
      master_pause = 0;
      if (by_pause) begin
        for (int t = 0; t < 8 && !req; t++) tick();
        if (!req || req_type != 2'd2) fail("firmware request not raised again after the pause");
      end
      ctl_stall = 0;
      for (int t = 0; t < DONE_TIMEOUT && apply_dones == start; t++) tick();
      if (apply_dones == start) fail("apply done never came after the withdrawal");
    end
  endtask

  task automatic test_training(int rounds);
    style = STYLE_RANDOM;
    for (int n = 0; n < rounds; n++) begin
      src_rate[0] = 20;
      src_rate[1] = 20;
      src_rate[2] = 20;
      clamp_percent = 2;
      win_len = (rnd(3) == 0) ? 10'(1 + rnd(4)) : 10'd64;
      drop_permille = (rnd(2) == 0) ? 0 : 30;
      repeat (20 + rnd(100)) tick();
      for (int k = rnd(6); k > 0; k--) begin
        bit got_done;
        train_once(5, got_done);
      end
      sources_off();
      train_until_clean(5);
    end
  endtask

  task automatic test_tracking(int cycles);
    style = STYLE_TRACK;
    clamp_percent = 1;
    drop_permille = 10;
    win_len = 10'd64;
    master_tracking = 1;
    for (int t = 0; t < cycles; t++) begin
      if (t % 200 == 0) src_rate[3] = (rnd(3) == 0) ? 0 : 10;
      tick();
    end
    sources_off();
    wait_clean(DONE_TIMEOUT * 4);
    master_tracking = 0;
    tick();
  endtask

  // Tracking stops inside an acknowledged window, which runs on by the window
  // rules. Its limited codes stay pending and are not requested while paused.
  task automatic test_stop_window();
    for (int n = 0; n < 4; n++) begin
      int count = 2 + rnd(SLOTS - 1);
      int expected;
      bit chosen[SLOTS];
      train_until_clean(0);
      pend_slots(count, KIND_RD, 5, 20, chosen);
      win_len = (n % 2 == 0) ? 10'd64 : 10'(1 + rnd(count));
      expected = (count < int'(win_len)) ? count : int'(win_len);
      drop_permille = 0;
      repeat (QUIET + 4) tick();

      master_tracking = 1;
      for (int t = 0; t < DONE_TIMEOUT && !(req && ack); t++) tick();
      if (!(req && ack)) fail("tracking window never granted");
      repeat (rnd(2)) tick();
      master_tracking = 0;
      master_pause = 1;
      for (int t = 0; t < DONE_TIMEOUT && req; t++) tick();
      repeat (2) tick();
      if (window_count != expected) begin
        fail($sformatf("stopped tracking window applied %0d groups, expected %0d", window_count,
                       expected));
      end

      for (int t = 0; t < 50; t++) begin
        tick();
        if (req) fail("request raised while paused");
      end
      if (!code.dirty_any) fail("limited codes no longer pending after the stop");
      pause_holds++;
      master_pause = 0;
      repeat (4) tick();
      if (req) fail("request raised after the pause without a source");
      win_len = 10'd64;
      train_until_clean(0);
    end
  endtask

  // a firmware window acknowledged when the pause begins runs on and completes
  task automatic test_stop_apply();
    for (int n = 0; n < 4; n++) begin
      int start = apply_dones;
      for (int k = 0; k < 8; k++) write_now(4, KIND_VREF, rnd(RANKS), rnd(GROUPS), '1, rnd(128));
      win_len = 10'd64;
      drop_permille = 0;
      apply_pulse = 1;
      for (int t = 0; t < DONE_TIMEOUT && !(req && ack); t++) tick();
      if (!(req && ack)) fail("firmware window never granted");
      repeat (rnd(3)) tick();
      master_pause = 1;
      for (int t = 0; t < DONE_TIMEOUT && apply_dones == start; t++) tick();
      if (apply_dones == start) fail("acknowledged firmware window did not complete in the pause");
      master_pause = 0;
      tick();
    end
  endtask

  // a training request raised in the cycle that shows a tracking window's done
  task automatic test_handover();
    for (int n = 0; n < 4; n++) begin
      int start;
      write_group(3, n, rnd(RANKS), rnd(GROUPS), 1);
      sources_off();
      repeat (QUIET) tick();
      master_tracking = 1;
      for (int t = 0; t < DONE_TIMEOUT && !win.done; t++) tick();
      if (!win.done) fail("tracking window never ended");
      master_tracking = 0;
      master_req = 1;
      tick();
      start = dones;
      wait_done(start);
      master_req = 0;
      tick();
    end
  endtask

  task automatic test_busy(int cycles, bit with_reset);
    int reset_at = with_reset ? cycles / 2 + rnd(cycles / 4) : -1;
    int pause_left = 0;
    style = STYLE_RANDOM;
    clamp_percent = 3;
    restore_percent = 10;
    drop_permille = 20;
    for (int t = 0; t < cycles; t++) begin
      if (t % 100 == 0) begin
        for (int s = 0; s < SOURCES; s++) src_rate[s] = rnd(4) * 5;
        style = (rnd(2) == 0) ? STYLE_RANDOM : STYLE_TRACK;
      end
      // a pause follows a tracking stop, and no other master requests during it
      if (pause_left > 0) pause_left--;
      master_pause = pause_left > 0;
      if (!master_pause && rnd(60) == 0) master_req = !master_req;
      if (!master_pause && rnd(200) == 0) begin
        master_tracking = !master_tracking;
        if (!master_tracking && !master_req && rnd(2) == 0) pause_left = 1 + rnd(40);
      end
      if (!master_pause && rnd(400) == 0) apply_pulse = 1;
      if (!req && rnd(300) == 0) win_len = (rnd(2) == 0) ? 10'(1 + rnd(6)) : 10'd64;
      // reset lands in a window where possible
      if (reset_at >= 0 && t >= reset_at && (req || t > reset_at + 500)) begin
        reset_at = -1;
        for (int s = 0; s < SOURCES; s++) begin
          src_rate[s]  = 0;
          src_valid[s] = 0;
        end
        master_req = 0;
        master_tracking = 0;
        master_pause = 0;
        pause_left = 0;
        ack = 0;
        ctl_state = CTL_IDLE;
        rst_n = 0;
        repeat (3) tick();
        rst_n = 1;
      end
      tick();
    end
    sources_off();
    master_tracking = 0;
    master_pause = 0;
    restore_percent = 0;
    drop_permille   = 0;
    // A request held from the random phase may have had its done already, and
    // the block answers a held request once, so the master asks afresh.
    master_req = 0;
    tick();
    train_until_clean(0);
    if (apply_pending) apply_and_wait();
  endtask

  initial begin
    name = $sformatf("%0dx%0dx%0d fine %0d", RANKS, GROUPS, GROUP_BITS, FINE_W);
    rng_state = SEED;
    errors = 0;
    finished = 0;
    cycle = 0;
    prev_rst_n = 1;
    last_accept = 0;
    last_grant = 0;
    prev_req = 0;
    prev_ack = 0;
    prev_want = 0;
    prev_keep = 0;
    prev_master_pause = 0;
    prev_master_req = 0;
    prev_master_tracking = 0;
    prev_win_len = 64;
    window_start = 0;
    seen_done = 0;
    seen_dirty_any = 0;
    seen_settled = 0;
    windows = 0;
    applications = 0;
    tracking_applications = 0;
    limited_applications = 0;
    late_closes = 0;
    withdraw_holds = 0;
    run_ons = 0;
    pause_holds = 0;
    order_checks = 0;
    rotations = 0;
    bound_checks = 0;
    clamps = 0;
    ack_drops = 0;
    withdrawals = 0;
    apply_dones = 0;
    fw_overtakes = 0;
    dones = 0;
    accepts = 0;
    build_map();
    model_reset();
    for (int s = 0; s < SOURCES; s++) begin
      src_valid[s] = 0;
      src_rate[s]  = 0;
      src_kind[s]  = CODE_RD;
      src_rank[s]  = '0;
      src_group[s] = '0;
      src_mask[s]  = '0;
      src_value[s] = '0;
      src_limit[s] = 0;
    end
    style = STYLE_RANDOM;
    clamp_percent = 0;
    restore_percent = 0;
    drop_permille = 0;
    ctl_stall = 0;
    ctl_state = CTL_IDLE;
    ctl_count = 0;
    ack = 0;
    master_req = 0;
    master_tracking = 0;
    master_withdraw = 0;
    master_pause = 0;
    apply_pulse = 0;
    win_len = 10'd64;
    rst_n = 0;
    repeat (3) tick();
    rst_n = 1;
    repeat (3) tick();

    train_until_clean(0);
    test_clamp();
    for (int n = 0; n < 6; n++) test_order(0);
    for (int n = 0; n < 6; n++) test_order(1);
    for (int n = 0; n < 4; n++) test_rotation();
    test_withdraw();
    test_fw_withdraw(0);
    test_race();
    test_training(8);
    test_tracking(BUSY_CYCLES / 2);
    test_busy(BUSY_CYCLES, 1);
    test_busy(BUSY_CYCLES / 2, 0);
    test_handover();
    test_stop_window();
    test_fw_withdraw(1);
    test_stop_apply();
    repeat (8) tick();

    if (code.dirty_any) fail("dirty at the end");
    for (int c = 0; c < CODES; c++) begin
      if (shadow_m[c] != obs[c]) begin
        fail($sformatf("code %0d ends at %0d, shadow %0d", c, obs[c], shadow_m[c]));
        break;
      end
    end
    if (windows == 0 || applications == 0) fail("no application seen");
    if (tracking_applications == 0) fail("no tracking application seen");
    if (order_checks == 0) fail("no order check made");
    if (rotations == 0) fail("no tie resolved by the rotation");
    if (bound_checks == 0) fail("no window bound checked");
    if (clamps == 0) fail("no clamp seen");
    if (ack_drops == 0) fail("no early acknowledge drop seen");
    if (withdrawals == 0) fail("no withdrawal seen");
    if (apply_dones == 0) fail("no firmware apply seen");
    if (limited_applications == 0) fail("no application of a limited slot seen");
    if (late_closes == 0) fail("no window end with budget left checked");
    if (withdraw_holds == 0) fail("no withdrawn firmware request seen");
    if (fw_overtakes == 0) fail("no firmware write taken ahead of an engine");
    if (run_ons == 0) fail("no acknowledged window ran on after its request fell");
    if (pause_holds == 0) fail("no request held back by a pause");

    $display(
        "%s: %0d cycles, %0d writes, %0d windows, %0d applications (%0d tracking), %0d order checks,",
        name, cycle, accepts, windows, applications, tracking_applications, order_checks);
    $display("%s: %0d ties taken in turn, %0d window bound checks", name, rotations, bound_checks);
    $display("%s: %0d dones, %0d clamps, %0d ack drops, %0d withdrawals, %0d applies, %0d errors",
             name, dones, clamps, ack_drops, withdrawals, apply_dones, errors);
    $display("%s: %0d firmware writes taken ahead of an engine", name, fw_overtakes);
    $display("%s: %0d clocks of acknowledged windows after their request fell, %0d pauses held",
             name, run_ons, pause_holds);
    $display("%s: %0d limited applications, %0d window ends with budget left checked", name,
             limited_applications, late_closes);
    finished = 1;
  end

endmodule
