package gly_ref_pkg;

  import gly_pkg::*;

  localparam int TABLE_SIZE = 32;
  localparam int PROG_SIZE = 8;
  localparam int VREF_SLOTS = 16;
  localparam int LATENCY_PHASES = 8;
  localparam int MAX_LANES = 256;

  // lane result status
  localparam int RES_NONE = 0;
  localparam int RES_CENTRED = 1;
  localparam int RES_FAILED = 2;

  typedef struct {
    int left;
    int right;
    int centre;
    int status;
  } lane_result_t;

  typedef struct {
    int width;
    int live;
    bit valid;
  } eye_point_t;

  typedef struct {
    bit arrived;
    int phase;
    int cand;
  } arrival_t;

  typedef struct {
    int kind;
    bit pre_all;
    bit mrr_slot;
    int wait_clocks;
    int mr_addr;
    int mr_data;
    int row;
    int col;
    int bank;
  } ref_table_t;

  typedef struct {
    int kind;
    int entry_start;
    int entry_count;
    int mid_start;
    int mid_count;
    int exit_start;
    int exit_count;
  } ref_prog_t;

  // code ranges

  function automatic int code_max(int fine_w);
    return (1 << (COARSE_W + fine_w)) - 1;
  endfunction

  function automatic int code_centre(int fine_w);
    return 1 << (fine_w + 1);
  endfunction

  function automatic int ui_steps(int fine_w);
    return 1 << fine_w;
  endfunction

  // result and eye-map words

  function automatic lane_result_t result_unpack(bit [31:0] word);
    lane_result_t result;
    result.left   = int'(word[8:0]);
    result.right  = int'(word[17:9]);
    result.centre = int'(word[26:18]);
    result.status = int'(word[29:27]);
    return result;
  endfunction

  function automatic bit [31:0] result_pack(lane_result_t result);
    bit [31:0] word;
    word[8:0]   = result.left[8:0];
    word[17:9]  = result.right[8:0];
    word[26:18] = result.centre[8:0];
    word[29:27] = result.status[2:0];
    return word;
  endfunction

  function automatic eye_point_t eye_point_unpack(bit [31:0] word);
    eye_point_t point;
    point.width = int'(word[8:0]);
    point.live  = int'(word[12:9]);
    point.valid = word[15];
    return point;
  endfunction

  function automatic bit [15:0] result_address(int rank, int kind, int lane);
    return 16'h2000 + 16'(rank * 'h800) + 16'(kind * 'h400) + 16'(lane * 4);
  endfunction

  function automatic bit [15:0] eye_map_address(int rank, int group, int point);
    return 16'h4000 + 16'(rank * 'h800) + 16'(group * 'h40) + 16'(point * 4);
  endfunction

  function automatic bit [15:0] code_address(int rank, int kind, int index);
    bit [15:0] offset;
    case (kind)
      0: offset = 16'h000;
      1: offset = 16'h400;
      2: offset = 16'h800;
      3: offset = 16'h880;
      default: offset = 16'h900;
    endcase
    return 16'h8000 + 16'(rank * 'h1000) + offset + 16'(index * 4);
  endfunction

  // centring

  function automatic int centre_of(int left, int right);
    return (left + right + 1) >>> 1;
  endfunction

  // Widest run of passing positions, the first one on a tie. Returns 0 when
  // nothing passes.
  function automatic bit widest_run(input bit pass_map[], output int left, output int right);
    int run_start;
    int best_width;
    best_width = 0;
    run_start = -1;
    left = 0;
    right = 0;
    for (int position = 0; position <= pass_map.size(); position++) begin
      bit passing;
      passing = (position < pass_map.size()) && pass_map[position];
      if (passing && run_start < 0) run_start = position;
      if (!passing && run_start >= 0) begin
        if (position - run_start > best_width) begin
          best_width = position - run_start;
          left = run_start;
          right = position - 1;
        end
        run_start = -1;
      end
    end
    return best_width > 0;
  endfunction

  // vref points

  function automatic void vref_order(input int count, input int nominal, output int order[$]);
    order.delete();
    order.push_back(nominal);
    for (int point = nominal - 1; point >= 0; point--) order.push_back(point);
    for (int point = nominal + 1; point < count; point++) order.push_back(point);
  endfunction

  // Widest narrowest eye, then nearer the nominal point, then the lower index.
  // Returns -1 when no point of the group is valid.
  function automatic int vref_choice(input eye_point_t map[], input int count, input int nominal);
    int best;
    best = -1;
    for (int point = 0; point < count; point++) begin
      int distance;
      int best_distance;
      if (!map[point].valid) continue;
      if (best < 0) begin
        best = point;
        continue;
      end
      distance = (point > nominal) ? point - nominal : nominal - point;
      best_distance = (best > nominal) ? best - nominal : nominal - best;
      if (map[point].width > map[best].width) best = point;
      else if (map[point].width == map[best].width && distance < best_distance) best = point;
    end
    return best;
  endfunction

  // write leveling and gate edges

  // Counted rising edge of a sweep of votes nearest the centre, the lower code
  // on a tie. Returns -1 when no edge counts.
  function automatic int edge_choice(input bit votes[], input int start, input int centre,
                                     input int stable);
    int best;
    int runs;
    if (stable < 1) stable = 1;
    best = -1;
    for (int i = stable; i < votes.size(); i++) begin
      bit quiet;
      int ones;
      int zeros;
      bit counted;
      if (!votes[i]) continue;
      quiet = 1;
      for (int k = i - stable; k < i; k++) if (votes[k]) quiet = 0;
      if (!quiet) continue;
      ones = 0;
      zeros = 0;
      counted = 0;
      for (int k = i; k < votes.size(); k++) begin
        if (votes[k]) begin
          ones++;
          zeros = 0;
        end else begin
          zeros++;
          ones = 0;
        end
        if (ones == stable) begin
          counted = 1;
          break;
        end
        if (zeros == stable) break;
      end
      if (!counted) continue;
      runs = start + i;
      if (best < 0) best = runs;
      else if ((runs > centre ? runs - centre : centre - runs) <
               (best > centre ? best - centre : centre - best))
        best = runs;
    end
    return best;
  endfunction

  // Lowest offset at which a gate window holds the pattern, -1 for none.
  function automatic int gate_offset(bit [31:0] window, bit [31:0] pattern, int length);
    if (length < 1 || length > 32) return -1;
    if ((pattern & ((length == 32) ? 32'hFFFF_FFFF : ((32'h1 << length) - 1))) == 0) return -1;
    for (int offset = 0; offset <= 32 - length; offset++) begin
      bit same;
      same = 1;
      for (int b = 0; b < length; b++) if (window[offset+b] != pattern[b]) same = 0;
      if (same) return offset;
    end
    return -1;
  endfunction

  // Offset of a clean phase, -1 when the phase is not clean. Every read must
  // equal the first read over the first read's match.
  function automatic int gate_clean_offset(input bit [31:0] windows[], input bit [31:0] pattern,
                                           input int length);
    int offset;
    if (windows.size() == 0) return -1;
    offset = gate_offset(windows[0], pattern, length);
    if (offset < 0) return -1;
    foreach (windows[i])
      for (int b = offset; b < offset + length; b++) if (windows[i][b] != windows[0][b]) return -1;
    return offset;
  endfunction

  // First beat of a gate read's DQS window after its clock's first beat. The
  // window opens a beat ahead of the preamble, so a LATENCY one beat high still
  // holds the preamble's first beat.
  function automatic int gate_base(int latency, int pre_beats);
    return (latency > pre_beats + 1) ? latency - pre_beats - 1 : 0;
  endfunction

  function automatic int gate_first_rise(bit [31:0] pattern, int length);
    for (int b = 0; b < length && b < 32; b++) if (pattern[b]) return b;
    return -1;
  endfunction

  // Centre of the fine search from the two beat phases, the lower one kept
  // and phase 0 on a tie. Returns -1 when neither phase is clean.
  function automatic int gate_centre(int offset_zero, int offset_half, int base, int first_rise,
                                     int fine_w);
    int unit;
    int zero;
    int half;
    unit = 1 << fine_w;
    zero = (base + offset_zero + first_rise) * unit - unit / 2;
    half = (base + offset_half + first_rise) * unit;
    if (offset_zero >= 0 && (offset_half < 0 || zero <= half)) return zero;
    if (offset_half >= 0) return half;
    return -1;
  endfunction

  // latency

  function automatic int phase_code(int phase, int fine_w);
    return code_centre(fine_w) + phase * (1 << (fine_w - 3));
  endfunction

  function automatic int estimated_centre(arrival_t arrival, int alignment, int fine_w);
    return phase_code(arrival.phase, fine_w) + (arrival.cand - alignment) * ui_steps(fine_w);
  endfunction

  // Most arrived lanes inside the code range, then the largest smallest
  // margin, then the smallest alignment. ok is 0 when fewer than half of the
  // lanes arrived.
  function automatic int latency_choice(input arrival_t arrivals[], input int lo, input int hi,
                                        input int fine_w, output bit ok);
    int arrived;
    int best;
    int best_count;
    int best_margin;
    arrived = 0;
    foreach (arrivals[lane]) if (arrivals[lane].arrived) arrived++;
    ok = (2 * arrived >= arrivals.size());
    best = lo;
    best_count = -1;
    best_margin = -1;
    for (int alignment = lo; alignment <= hi; alignment++) begin
      int in_range;
      int margin;
      in_range = 0;
      margin   = -1;
      foreach (arrivals[lane]) begin
        int estimate;
        int lane_margin;
        if (!arrivals[lane].arrived) continue;
        estimate = estimated_centre(arrivals[lane], alignment, fine_w);
        if (estimate < 0 || estimate > code_max(fine_w)) continue;
        lane_margin = (estimate < code_max(fine_w) - estimate) ? estimate :
            code_max(fine_w) - estimate;
        if (in_range == 0 || lane_margin < margin) margin = lane_margin;
        in_range++;
      end
      if (in_range > best_count || (in_range == best_count && margin > best_margin)) begin
        best = alignment;
        best_count = in_range;
        best_margin = margin;
      end
    end
    return best;
  endfunction

  // Arrival of one lane from the channel truth. With sure set, a phase counts
  // only when every jitter value keeps the code inside the eye, otherwise when
  // any does, so the two calls bound what the block can see.
  function automatic arrival_t arrival_predict(
      input real eye_centre, input real eye_width, input int jitter, input int latency_true,
      input int lo, input int hi, input int fine_w, input bit sure);
    arrival_t arrival;
    real half;
    arrival.arrived = 0;
    arrival.phase = 0;
    arrival.cand = 0;
    half = eye_width / 2.0 + (sure ? -jitter : jitter);
    if (half <= 0.0) return arrival;
    for (int phase = 0; phase < LATENCY_PHASES; phase++) begin
      for (int shift = -4; shift <= 4; shift++) begin
        real offset;
        int  cand;
        offset = real'(phase_code(phase, fine_w)) - eye_centre - real'(shift * ui_steps(fine_w));
        if (offset < 0.0) offset = -offset;
        if (offset >= half) continue;
        cand = latency_true - shift;
        if (cand < lo || cand > hi) continue;
        arrival.arrived = 1;
        arrival.phase = phase;
        arrival.cand = cand;
        return arrival;
      end
    end
    return arrival;
  endfunction

  // Expected sampling centre at the latency that the block reports. A
  // reported latency one beat short moves every eye one UI up the code range.
  function automatic real aligned_centre(real true_centre, int latency_true, int latency_reported,
                                         int fine_w);
    return true_centre + real'((latency_true - latency_reported) * ui_steps(fine_w));
  endfunction

  // Write-loop rate of one group after a count, in 2^-20 count per clock. A count
  // 65535 clocks or more after the previous one leaves the rate. A gap longer
  // than 2^KI_SHIFT divides by the power of two at or above it instead, so one
  // count never corrects more than its own rate error.
  function automatic longint osc_rate(longint rate, int count, int last, longint dt,
                                      int ki_shift);
    longint next;
    longint limit;
    int shift;
    if (dt >= 65535) return rate;
    shift = ki_shift;
    while ((longint'(1) << shift) < dt) shift++;
    next = rate + (((longint'(count - last) <<< 20) - rate * dt) >>> shift);
    limit = (longint'(1) << 19) - 1;
    if (next > limit) next = limit;
    if (next < -limit) next = -limit;
    return next;
  endfunction

  // Write-loop step of one group from an oscillator count, with V' the rate
  // after the update and the age of the count (plus LEAD in tracking). A clear
  // rate rounds toward the drift, a small one to nearest.
  function automatic int osc_write_step(int count, int base, longint rate, longint lead_age,
                                        int gain, int fine_w);
    longint n;
    longint bias;
    longint k;
    longint limit;
    n = longint'(count - base) * 16 + ((rate * lead_age) >>> 16);
    if (rate < 256 && rate > -256) bias = 2048;
    else bias = ((rate < 0) == (gain < 0)) ? 4095 : 0;
    k = (n * longint'(gain) + bias) >>> 12;
    limit = (longint'(1) << (2 + fine_w)) - 1;
    if (k > limit) k = limit;
    if (k < -limit) k = -limit;
    return int'(k);
  endfunction

  // Clocks by which a read target aims past the pass that wrote it (U of the read
  // loop), and the oldest read target that a window applies when the shadow port
  // takes every write at once.
  function automatic longint read_target_lead(int lead, int interval);
    longint aim;
    aim = longint'(lead) + longint'(interval / 2);
    return (aim > 65535) ? 65535 : aim;
  endfunction

  function automatic longint read_target_age_limit(int interval, int ranks, int lanes);
    return longint'(interval) + longint'(ranks * lanes) + 16;
  endfunction

  // Windows within which every one of D groups pending in the largest class is
  // applied. A WIN_LEN of 0 counts as 1.
  function automatic int fair_windows(int pending, int win_len);
    int length;
    length = (win_len == 0) ? 1 : win_len;
    return (pending + length - 1) / length;
  endfunction

  function automatic bit near(real observed, real expected, real tolerance);
    real error;
    error = observed - expected;
    if (error < 0.0) error = -error;
    return error <= tolerance;
  endfunction

  // patterns

  function automatic bit [15:0] prbs_burst(bit [14:0] seed, int index, bit invert);
    bit [14:0] state;
    bit [15:0] bits;
    state = seed;
    for (int step = 0; step < 16 * index; step++) state = {state[13:0], state[14] ^ state[13]};
    for (int beat = 0; beat < 16; beat++) begin
      bits[beat] = state[14] ^ invert;
      state = {state[13:0], state[14] ^ state[13]};
    end
    return bits;
  endfunction

  function automatic bit [15:0] lfsr_burst(bit [7:0] seed, int index, bit invert);
    bit [ 7:0] state;
    bit [15:0] bits;
    state = seed;
    for (int step = 0; step < 16 * index; step++) begin
      state = {state[6:0], state[7] ^ state[5] ^ state[4] ^ state[3]};
    end
    for (int beat = 0; beat < 16; beat++) begin
      bits[beat] = state[7] ^ invert;
      state = {state[6:0], state[7] ^ state[5] ^ state[4] ^ state[3]};
    end
    return bits;
  endfunction

  // register decode

  function automatic ref_table_t table_decode(bit [31:0] word0, bit [31:0] word1, bit [31:0] word2);
    ref_table_t entry;
    entry.kind = int'(word0[2:0]);
    entry.pre_all = word0[3];
    entry.mrr_slot = word0[4];
    entry.wait_clocks = int'(word0[15:8]);
    entry.mr_addr = int'(word0[23:16]);
    entry.mr_data = int'(word0[31:24]);
    entry.row = int'(word1[17:0]);
    entry.col = int'(word2[10:0]);
    entry.bank = int'(word2[20:16]);
    return entry;
  endfunction

  function automatic ref_prog_t prog_decode(bit [31:0] word0, bit [31:0] word1);
    ref_prog_t entry;
    entry.kind = int'(word0[3:0]);
    entry.entry_start = int'(word0[12:8]);
    entry.entry_count = int'(word0[21:16]);
    entry.mid_start = int'(word1[4:0]);
    entry.mid_count = int'(word1[13:8]);
    entry.exit_start = int'(word1[20:16]);
    entry.exit_count = int'(word1[29:24]);
    return entry;
  endfunction

  // configuration as firmware left it

  class gly_ref_cfg;
    int ranks;
    int groups;
    int group_bits;
    int lanes;
    int fine_w;

    int n_reads;
    int passes;
    bit pat_rd;
    int pat_mra;
    int lat_lo;
    int lat_hi;
    int win_len;
    int err_thresh;
    int vref_nominal;
    int vref_count;
    int vref_list[VREF_SLOTS];
    bit [7:0] seed0;
    bit [7:0] seed1;
    int train_row;
    int train_bank;
    int train_col;
    int osc_start_idx;
    int osc_start_cnt;
    int osc_read_idx;
    int osc_read_cnt;
    bit [14:0] prbs_seed[];
    bit wr_invert[];
    bit rd_lfsr_sel[];
    bit rd_invert[];
    ref_table_t table_entries[TABLE_SIZE];
    ref_prog_t prog[PROG_SIZE];

    function new(int ranks, int groups, int group_bits, int fine_w);
      this.ranks = ranks;
      this.groups = groups;
      this.group_bits = group_bits;
      this.lanes = groups * group_bits;
      this.fine_w = fine_w;
      prbs_seed = new[lanes];
      wr_invert = new[lanes];
      rd_lfsr_sel = new[lanes];
      rd_invert = new[lanes];
    endfunction

    // Decodes one configuration word as read back from the block.
    function void load(bit [15:0] address, bit [31:0] word);
      if (address == 16'h0020) begin
        n_reads = int'(word[5:0]);
        passes  = int'(word[11:8]);
        pat_rd  = word[12];
        pat_mra = int'(word[23:16]);
      end else if (address == 16'h0024) begin
        lat_lo = int'(word[9:0]);
        lat_hi = int'(word[25:16]);
      end else if (address == 16'h0030) begin
        win_len = int'(word[9:0]);
        err_thresh = int'(word[25:16]);
      end else if (address == 16'h0034) begin
        vref_nominal = int'(word[3:0]);
        vref_count   = int'(word[8:4]);
      end else if (address == 16'h0038) begin
        seed0 = word[7:0];
        seed1 = word[15:8];
      end else if (address == 16'h003C) begin
        train_row  = int'(word[17:0]);
        train_bank = int'(word[28:24]);
      end else if (address == 16'h0040) begin
        train_col = int'(word[10:0]);
      end else if (address == 16'h0084) begin
        osc_start_idx = int'(word[4:0]);
        osc_start_cnt = int'(word[10:5]);
        osc_read_idx = int'(word[20:16]);
        osc_read_cnt = int'(word[26:21]);
      end else if (address >= 16'h0060 && address < 16'h0070) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          vref_list[int'(address-16'h0060)+byte_index] = int'(word[8*byte_index+:7]);
        end
      end else if (address >= 16'h0400 && address < 16'h0800) begin
        int lane;
        lane = int'(address - 16'h0400) >> 2;
        if (lane < lanes) begin
          prbs_seed[lane]   = word[14:0];
          wr_invert[lane]   = word[16];
          rd_lfsr_sel[lane] = word[17];
          rd_invert[lane]   = word[18];
        end
      end
    endfunction

    function bit [15:0] wr_burst(int lane, int index);
      return prbs_burst(prbs_seed[lane], index, wr_invert[lane]);
    endfunction

    function bit [15:0] rd_burst(int lane, int index);
      return lfsr_burst(rd_lfsr_sel[lane] ? seed1 : seed0, index, rd_invert[lane]);
    endfunction

    function int table_commands(int start, int count, output ref_table_t entries[$]);
      entries.delete();
      for (int offset = 0; offset < count; offset++) begin
        ref_table_t entry;
        entry = table_entries[(start+offset)%TABLE_SIZE];
        if (entry.kind != 7) entries.push_back(entry);
      end
      return entries.size();
    endfunction

    // Least clocks from the acceptance of each command of a range to the
    // acceptance of the next one: its own WAIT and that of every WAIT entry
    // in between.
    function void range_gaps(int start, int count, output int gaps[$]);
      int pending;
      bit started;
      gaps.delete();
      pending = 0;
      started = 0;
      for (int offset = 0; offset < count; offset++) begin
        ref_table_t entry;
        entry = table_entries[(start+offset)%TABLE_SIZE];
        if (entry.kind == 7) begin
          pending += entry.wait_clocks;
          continue;
        end
        if (started) gaps.push_back(pending);
        pending = 1 + entry.wait_clocks;
        started = 1;
      end
    endfunction
  endclass

  // one accepted command at the port

  class gly_ref_cmd;
    longint cycle;
    int kind;
    int rank;
    int bank;
    int row;
    int col;
    int mr_addr;
    int mr_data;
    bit [15:0] wdata[];
    bit wdata_zero;
  endclass

  // Command stream of one step, checked against the table and the traffic
  // rules once the step has ended.
  class gly_ref_stream;
    gly_ref_cfg cfg;
    gly_ref_cmd commands[$];
    longint windows[$];
    int errors;
    int checked_steps;
    int checked_writes;
    int spacing_checks;
    string name;

    function new(gly_ref_cfg cfg);
      this.cfg = cfg;
      errors = 0;
      checked_steps = 0;
      checked_writes = 0;
      spacing_checks = 0;
    endfunction

    function void clear();
      commands.delete();
      windows.delete();
    endfunction

    function void add_command(gly_ref_cmd command);
      commands.push_back(command);
    endfunction

    function void add_window(longint cycle);
      windows.push_back(cycle);
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR: ref %s: %s", name, message);
    endfunction

    function string kind_name(int kind);
      case (kind)
        0: return "ACT";
        1: return "RD";
        2: return "WR";
        3: return "PRE";
        4: return "MRW";
        5: return "MRR";
        default: return $sformatf("type %0d", kind);
      endcase
    endfunction

    function void expect_table(gly_ref_cmd command, ref_table_t entry, int rank, string where);
      if (command.kind != entry.kind) begin
        fail($sformatf(
             "%s: %s at cycle %0d, table has %s",
             where,
             kind_name(
                 command.kind
             ),
             command.cycle,
             kind_name(
                 entry.kind
             )
             ));
        return;
      end
      if (command.rank != rank)
        fail($sformatf("%s: rank %0d, expected %0d", where, command.rank, rank));
      case (entry.kind)
        0: begin
          if (command.bank != entry.bank || command.row != entry.row) begin
            fail($sformatf(
                 "%s: ACT bank %0d row %0d, table bank %0d row %0d",
                 where,
                 command.bank,
                 command.row,
                 entry.bank,
                 entry.row
                 ));
          end
        end
        1, 2: begin
          if (command.bank != entry.bank || command.col != entry.col) begin
            fail($sformatf(
                 "%s: %s bank %0d col %0d, table bank %0d col %0d",
                 where,
                 kind_name(
                     entry.kind
                 ),
                 command.bank,
                 command.col,
                 entry.bank,
                 entry.col
                 ));
          end
          if (entry.kind == 2 && !command.wdata_zero)
            fail($sformatf("%s: table WR data not zero", where));
        end
        3: begin
          if (entry.pre_all && (command.bank != 31 || !command.col[10])) begin
            fail($sformatf(
                 "%s: PRE bank %0d col %03x, expected a precharge of all banks",
                 where,
                 command.bank,
                 command.col
                 ));
          end
          if (!entry.pre_all && command.bank != entry.bank) begin
            fail($sformatf("%s: PRE bank %0d, table bank %0d", where, command.bank, entry.bank));
          end
          if (command.col != (entry.pre_all ? 'h400 : 0)) begin
            fail($sformatf("%s: PRE col %03x, expected %03x from PRE_ALL %0d", where, command.col,
                           entry.pre_all ? 'h400 : 0, entry.pre_all));
          end
        end
        4: begin
          if (command.mr_addr != entry.mr_addr || command.mr_data != entry.mr_data) begin
            fail($sformatf(
                 "%s: MRW %0d data %02x, table MRW %0d data %02x",
                 where,
                 command.mr_addr,
                 command.mr_data,
                 entry.mr_addr,
                 entry.mr_data
                 ));
          end
        end
        5: begin
          if (command.mr_addr != entry.mr_addr) begin
            fail($sformatf("%s: MRR %0d, table MRR %0d", where, command.mr_addr, entry.mr_addr));
          end
        end
        default: ;
      endcase
    endfunction

    function string describe(int index, int last);
      if (index > last) return "nothing";
      return $sformatf(
          "%s (mr %0d, bank %0d, col %0d) at clock %0d",
          kind_name(
              commands[index].kind
          ),
          commands[index].mr_addr,
          commands[index].bank,
          commands[index].col,
          commands[index].cycle
      );
    endfunction

    function bit is_pattern_read(gly_ref_cmd command);
      if (cfg.pat_rd) return command.kind == 1;
      return command.kind == 5 && command.mr_addr == cfg.pat_mra;
    endfunction

    // One read or write pass starting at commands[index]. Returns the index
    // after the pass.
    function int check_pass(int index, int last, int rank, bit write_pass, string where);
      int position;
      position = index;
      if (write_pass || cfg.pat_rd) begin
        if (position > last || commands[position].kind != 0) begin
          fail($sformatf(
               "%s: pass does not start with ACT but with %s", where, describe(position, last)));
          return last + 1;
        end
        if (commands[position].bank != cfg.train_bank || commands[position].row != cfg.train_row) begin
          fail($sformatf(
               "%s: ACT bank %0d row %0d, expected bank %0d row %0d",
               where,
               commands[position].bank,
               commands[position].row,
               cfg.train_bank,
               cfg.train_row
               ));
        end
        position++;
      end
      if (write_pass) begin
        for (int burst = 0; burst < cfg.n_reads; burst++) begin
          if (position > last || commands[position].kind != 2) begin
            fail($sformatf("%s: write %0d of the pass missing", where, burst));
            return last + 1;
          end
          check_column(commands[position], burst, where);
          check_write_data(commands[position], burst, where);
          position++;
        end
      end
      for (int burst = 0; burst < cfg.n_reads; burst++) begin
        if (position > last) begin
          fail($sformatf("%s: read %0d of the pass missing", where, burst));
          return last + 1;
        end
        if (write_pass || cfg.pat_rd) begin
          if (commands[position].kind != 1) begin
            fail($sformatf(
                 "%s: %s where read %0d of the pass was due",
                 where,
                 kind_name(
                     commands[position].kind
                 ),
                 burst
                 ));
            return last + 1;
          end
          check_column(commands[position], burst, where);
        end else if (!is_pattern_read(commands[position])) begin
          fail($sformatf(
               "%s: %s mr %0d where pattern MRR %0d was due",
               where,
               kind_name(
                   commands[position].kind
               ),
               commands[position].mr_addr,
               cfg.pat_mra
               ));
          return last + 1;
        end
        if (commands[position].rank != rank) begin
          fail($sformatf(
               "%s: read to rank %0d, step runs rank %0d", where, commands[position].rank, rank));
        end
        position++;
      end
      if (write_pass || cfg.pat_rd) begin
        if (position > last || commands[position].kind != 3) begin
          fail($sformatf(
               "%s: pass does not end with PRE but with %s", where, describe(position, last)));
          return last + 1;
        end
        if (commands[position].bank != cfg.train_bank) begin
          fail($sformatf(
               "%s: PRE bank %0d, expected %0d", where, commands[position].bank, cfg.train_bank));
        end
        if (commands[position].col != 0)
          fail($sformatf("%s: PRE col %03x, expected 0", where, commands[position].col));
        position++;
      end
      return position;
    endfunction

    function void check_column(gly_ref_cmd command, int burst, string where);
      int expected;
      expected = (cfg.train_col + 16 * burst) % (1 << COL_W);
      if (command.col != expected || command.bank != cfg.train_bank) begin
        fail($sformatf(
             "%s: %s %0d at bank %0d col %0d, expected bank %0d col %0d",
             where,
             kind_name(
                 command.kind
             ),
             burst,
             command.bank,
             command.col,
             cfg.train_bank,
             expected
             ));
      end
    endfunction

    function void check_write_data(gly_ref_cmd command, int burst, string where);
      int misses;
      misses = 0;
      checked_writes++;
      for (int lane = 0; lane < cfg.lanes; lane++) begin
        bit [15:0] expected;
        expected = cfg.wr_burst(lane, burst);
        if (command.wdata[lane] !== expected) begin
          if (misses < 4) begin
            fail($sformatf(
                 "%s: WR %0d lane %0d data %04x, expected %04x",
                 where,
                 burst,
                 lane,
                 command.wdata[lane],
                 expected
                 ));
          end
          misses++;
        end
      end
      if (misses > 4) fail($sformatf("%s: WR %0d, %0d lanes wrong in all", where, burst, misses));
    endfunction

    // Commands accepted between two windows form one segment. A segment with
    // traffic holds the passes of one position.
    function void segments(int first, int last, output int bounds[$]);
      int window_index;
      bounds.delete();
      bounds.push_back(first);
      window_index = 0;
      for (int index = first; index <= last; index++) begin
        bit crossed;
        crossed = 0;
        while (window_index < windows.size() && windows[window_index] < commands[index].cycle) begin
          window_index++;
          crossed = 1;
        end
        if (crossed && index != bounds[$]) bounds.push_back(index);
      end
      bounds.push_back(last + 1);
    endfunction

    // WAIT spacing of the commands of one range, from commands[first] on
    function void check_spacing(int start, int count, int first, string where);
      int gaps[$];
      cfg.range_gaps(start, count, gaps);
      foreach (gaps[index]) begin
        longint spacing;
        if (first + index + 1 >= commands.size()) return;
        spacing = commands[first+index+1].cycle - commands[first+index].cycle;
        spacing_checks++;
        if (spacing < longint'(gaps[index])) begin
          fail($sformatf(
               "%s: command %0d of the range accepted %0d clocks after the one before, WAIT gives %0d",
               where,
               index + 1,
               spacing,
               gaps[index]
               ));
        end
      end
    endfunction

    // Checks the whole step. Call once the step has ended normally.
    function void check_step(int step_kind, int rank, int prog_index);
      ref_prog_t entry;
      ref_table_t entry_range[$];
      ref_table_t mid_range[$];
      ref_table_t exit_range[$];
      int first;
      int last;
      int bounds[$];
      int traffic_segments;
      string where;

      entry = cfg.prog[prog_index];
      where = $sformatf("rank %0d entry %0d", rank, prog_index);
      checked_steps++;
      void'(cfg.table_commands(entry.entry_start, entry.entry_count, entry_range));
      void'(cfg.table_commands(entry.mid_start, entry.mid_count, mid_range));
      void'(cfg.table_commands(entry.exit_start, entry.exit_count, exit_range));

      if (step_kind == 1) begin
        ref_table_t all[$];
        all = {entry_range, mid_range, exit_range};
        if (commands.size() != all.size()) begin
          fail($sformatf(
               "%s: table step sent %0d commands, table names %0d",
               where,
               commands.size(),
               all.size()
               ));
        end
        foreach (all[index]) begin
          if (index < commands.size()) begin
            expect_table(commands[index], all[index], rank, $sformatf("%s command %0d", where, index
                         ));
          end
        end
        check_spacing(entry.entry_start, entry.entry_count, 0, $sformatf("%s entry range", where));
        check_spacing(entry.mid_start, entry.mid_count, entry_range.size(), $sformatf(
                      "%s mid range", where));
        check_spacing(entry.exit_start, entry.exit_count, entry_range.size() + mid_range.size(),
                      $sformatf("%s exit range", where));
        return;
      end

      if (commands.size() < entry_range.size() + exit_range.size()) begin
        fail($sformatf(
             "%s: %0d commands, fewer than the entry and exit ranges", where, commands.size()));
        return;
      end
      foreach (entry_range[index]) begin
        expect_table(commands[index], entry_range[index], rank, $sformatf(
                     "%s entry %0d", where, index));
      end
      check_spacing(entry.entry_start, entry.entry_count, 0, $sformatf("%s entry range", where));
      first = entry_range.size();
      last = commands.size() - 1;

      // a write eye ends with one oscillator measurement after its exit range
      if (step_kind == int'(STEP_WRITE_EYE)) begin
        ref_table_t measurement[$];
        ref_table_t read_range[$];
        void'(cfg.table_commands(cfg.osc_start_idx, cfg.osc_start_cnt, measurement));
        void'(cfg.table_commands(cfg.osc_read_idx, cfg.osc_read_cnt, read_range));
        measurement = {measurement, read_range};
        if (last - first + 1 < measurement.size() + exit_range.size()) begin
          fail($sformatf("%s: no room for the oscillator measurement", where));
        end else begin
          foreach (measurement[index]) begin
            expect_table(commands[last-measurement.size()+1+index], measurement[index], rank,
                         $sformatf("%s oscillator %0d", where, index));
          end
          check_spacing(cfg.osc_start_idx, cfg.osc_start_cnt, last - measurement.size() + 1,
                        $sformatf("%s oscillator start", where));
          check_spacing(cfg.osc_read_idx, cfg.osc_read_cnt, last - read_range.size() + 1, $sformatf(
                        "%s oscillator read", where));
          last -= measurement.size();
        end
      end

      foreach (exit_range[index]) begin
        expect_table(commands[last-exit_range.size()+1+index], exit_range[index], rank,
                     $sformatf("%s exit %0d", where, index));
      end
      check_spacing(entry.exit_start, entry.exit_count, last - exit_range.size() + 1, $sformatf(
                    "%s exit range", where));
      last -= exit_range.size();
      if (step_kind != int'(STEP_READ_EYE) && step_kind != int'(STEP_WRITE_EYE) &&
          step_kind != int'(STEP_LATENCY))
        return;

      segments(first, last, bounds);
      traffic_segments = 0;
      for (int segment = 0; segment + 1 < bounds.size(); segment++) begin
        int position;
        int stop;
        position = bounds[segment];
        stop = bounds[segment+1] - 1;
        if (position > stop) continue;
        traffic_segments++;
        if (step_kind == int'(STEP_LATENCY)) begin
          int reads;
          int expected;
          reads = 0;
          for (int index = position; index <= stop; index++) begin
            if (is_pattern_read(commands[index])) reads++;
            else if (!(cfg.pat_rd && (commands[index].kind == 0 || commands[index].kind == 3))) begin
              fail($sformatf("%s: %s in a latency phase", where, kind_name(commands[index].kind)));
            end
          end
          expected = 2 * (cfg.lat_hi - cfg.lat_lo + 1);
          if (reads != expected) begin
            fail($sformatf(
                 "%s: latency phase %0d has %0d pattern reads, expected %0d",
                 where,
                 traffic_segments - 1,
                 reads,
                 expected
                 ));
          end
        end else begin
          int errors_before;
          errors_before = errors;
          for (int pass = 0; pass < cfg.passes && errors == errors_before; pass++) begin
            position = check_pass(position, stop, rank, step_kind == int'(STEP_WRITE_EYE),
                                  $sformatf("%s position %0d pass %0d", where, segment, pass));
          end
          if (position <= stop && errors == errors_before) begin
            fail($sformatf(
                 "%s: %0d extra commands after the passes of a position", where, stop - position + 1
                 ));
          end
        end
      end
      if (step_kind == int'(STEP_LATENCY) && traffic_segments != LATENCY_PHASES) begin
        fail($sformatf(
             "%s: %0d latency phases with traffic, expected %0d",
             where,
             traffic_segments,
             LATENCY_PHASES
             ));
      end
    endfunction
  endclass

endpackage
