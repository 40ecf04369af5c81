// int indices and class fields read through handles are reported as unused bits
/* verilator lint_off UNUSEDSIGNAL */

module gly_slice_model
  import gly_pkg::*;
  import gly_tb_pkg::*;
#(
  parameter int RANKS = 2,
  parameter int GROUPS = 20,
  parameter int GROUP_BITS = 4,
  parameter int FINE_W = 6,
  localparam int LANES = GROUPS * GROUP_BITS
) (
  input  logic                                         clk,
  input  longint unsigned                              cycle,

  // dram side
  input  gly_mem_cmd_t                                 cmd,
  input  logic         [LANES-1:0][BEATS-1:0]          cmd_wdata,
  input  gly_mem_cmd_t                                 burst,
  input  logic         [LANES-1:0][BEATS-1:0]          burst_data,
  input  logic         [CHAN_RANKS-1:0][1:0]            level_mode,
  output gly_mem_cmd_t                                 capture,
  output logic         [LANES-1:0][BEATS-1:0]          capture_data,

  // codes
  input  logic [RANKS-1:0][LANES-1:0][COARSE_W-1:0]     rd_coarse,
  input  logic [RANKS-1:0][LANES-1:0][FINE_W-1:0]       rd_fine,
  input  logic [RANKS-1:0][LANES-1:0][COARSE_W-1:0]     wr_coarse,
  input  logic [RANKS-1:0][LANES-1:0][FINE_W-1:0]       wr_fine,
  input  logic [RANKS-1:0][GROUPS-1:0][RE_COARSE_W-1:0] re_coarse,
  input  logic [RANKS-1:0][GROUPS-1:0][FINE_W-1:0]      re_fine,
  input  logic [RANKS-1:0][GROUPS-1:0][COARSE_W-1:0]    wdqs_coarse,
  input  logic [RANKS-1:0][GROUPS-1:0][FINE_W-1:0]      wdqs_fine,
  input  logic [RANKS-1:0][GROUPS-1:0][VREF_W-1:0]      vref,

  // slice outputs
  output logic [LANES-1:0][BEATS-1:0]                   rd_dq,
  output logic [LANES-1:0][BEATS-1:0]                   rd_edge,
  output logic [GROUPS-1:0][BEATS-1:0]                  rd_dqs,
  output logic [GROUPS-1:0][BEATS-1:0]                  rd_valid,
  output logic [GROUPS-1:0][RANK_W-1:0]                 rd_rank,
  output logic [GROUPS-1:0]                             wl_fb
);

  localparam longint UNIT = 64'd1 << FINE_W;
  localparam longint BURST = 64'(BEATS);
  localparam longint RING = 128;

  // a lane inside an eye sees its burst at most this many beats early or late
  localparam longint MAX_LANE_SHIFT = 4;

  localparam int NOISE_POOL = 61;

  // data-lane jitter resolution, draws per fine step
  localparam int JITTER_RES = 64;

  typedef logic [LANES-1:0][BEATS-1:0] burst_t;
  typedef logic [GROUPS-1:0][BEATS-1:0] group_beats_t;
  typedef logic [GROUPS-1:0][RANK_W-1:0] group_rank_t;

  typedef struct {
    longint due;
    gly_mem_cmd_t cmd;
    burst_t data;
  } pending_t;

  typedef struct {
    longint due;
    logic [GROUPS-1:0] value;
  } feedback_t;

  gly_chan chan;
  gly_rng rng;

  // The intermittent glitch draws from its own generator, so the other draws
  // of a channel stay the same whether it is on or off.
  gly_rng glitch_rng;
  bit primed;

  // beat ring, one slot per clock
  burst_t ring_dq[RING];
  burst_t ring_edge[RING];
  group_beats_t ring_dqs[RING];
  group_beats_t ring_toggle[RING];
  group_beats_t ring_valid[RING];
  group_rank_t ring_rank[RING];

  // idle beats are copied from a pool of random bursts, which is much cheaper than
  // drawing 1280 fresh bits every clock
  burst_t noise[NOISE_POOL];

  logic [31:0] lane_noise[LANES];
  logic [31:0] group_noise[GROUPS];
  logic [31:0] dqs_noise[GROUPS];

  pending_t pending[$];
  feedback_t feedback[$];

  // values for the next clock
  burst_t dq_next;
  burst_t edge_next;
  group_beats_t dqs_next;
  group_beats_t valid_next;
  group_rank_t rank_next;
  logic [GROUPS-1:0] feedback_next;
  gly_mem_cmd_t capture_next;
  burst_t capture_data_next;

  function automatic void report(string msg);
    gly_tb.tb_error($sformatf("slice: %s", msg));
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if ((value % divisor != 0) && (value < 0)) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic int slot_of(longint beat);
    return int'(floor_div(beat, BURST) % RING);
  endfunction

  function automatic int beat_of(longint beat);
    return int'(beat - floor_div(beat, BURST) * BURST);
  endfunction

  function automatic longint nearest_eye(real offset);
    return longint'($rtoi($floor(offset / real'(UNIT) + 0.5)));
  endfunction

  // jitter generators
  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] s;
    s = state;
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  function automatic longint spread(logic [31:0] state, int amplitude);
    logic [31:0] remainder;
    if (amplitude <= 0) return 0;
    remainder = state % 32'(2 * amplitude + 1);
    return longint'(remainder) - longint'(amplitude);
  endfunction

  function automatic real lane_jitter(int lane);
    lane_noise[lane] = xorshift(lane_noise[lane]);
    if (chan.integer_jitter) return real'(spread(lane_noise[lane], chan.jitter));
    return real'(spread(lane_noise[lane], chan.jitter * JITTER_RES)) / real'(JITTER_RES);
  endfunction

  function automatic longint group_jitter(int group);
    group_noise[group] = xorshift(group_noise[group]);
    return spread(group_noise[group], chan.jitter);
  endfunction

  // Edges lie on whole steps, so the floor of a sample's own draw decides its
  // level exactly as the continuous draw would.
  function automatic longint sample_jitter(int group);
    longint draw;
    if (chan.dqs_jitter <= 0.0) return 0;
    dqs_noise[group] = xorshift(dqs_noise[group]);
    draw = spread(dqs_noise[group], $rtoi(chan.dqs_jitter * JITTER_RES));
    return floor_div(draw, JITTER_RES);
  endfunction

  // codes in fine steps
  function automatic longint rd_code(int rank, int lane);
    return longint'(rd_coarse[rank][lane]) * UNIT + longint'(rd_fine[rank][lane]);
  endfunction

  function automatic longint wr_code(int rank, int lane);
    return longint'(wr_coarse[rank][lane]) * UNIT + longint'(wr_fine[rank][lane]);
  endfunction

  function automatic longint re_code(int rank, int group);
    return longint'(re_coarse[rank][group]) * UNIT + longint'(re_fine[rank][group]);
  endfunction

  function automatic longint wdqs_code(int rank, int group);
    return longint'(wdqs_coarse[rank][group]) * UNIT + longint'(wdqs_fine[rank][group]);
  endfunction

  // ring access
  function automatic bit slot_ok(longint beat);
    longint slot;
    slot = floor_div(beat, BURST);
    if (slot <= longint'(cycle)) begin
      report($sformatf("burst beat %0d lands in clock %0d, already driven", beat, slot));
      return 0;
    end
    if (slot >= longint'(cycle) + RING - 1) begin
      report($sformatf("burst beat %0d lands beyond the beat ring", beat));
      return 0;
    end
    return 1;
  endfunction

  function automatic void put_lane(int lane, longint start, logic [BEATS-1:0] data,
                                   logic [BEATS-1:0] edge_bits);
    int first;
    int second;
    logic [2*BEATS-1:0] mask;
    logic [2*BEATS-1:0] wide_data;
    logic [2*BEATS-1:0] wide_edge;
    first = slot_of(start);
    second = slot_of(start + BURST);
    mask = 32'hFFFF << beat_of(start);
    wide_data = {16'h0, data} << beat_of(start);
    wide_edge = {16'h0, edge_bits} << beat_of(start);
    ring_dq[first][lane] = (ring_dq[first][lane] & ~mask[15:0]) | wide_data[15:0];
    ring_dq[second][lane] = (ring_dq[second][lane] & ~mask[31:16]) | wide_data[31:16];
    ring_edge[first][lane] = (ring_edge[first][lane] & ~mask[15:0]) | wide_edge[15:0];
    ring_edge[second][lane] = (ring_edge[second][lane] & ~mask[31:16]) | wide_edge[31:16];
  endfunction

  // only one rank's beats may be valid in a group clock, so a clashing part is dropped
  function automatic void put_valid(int group, longint start, int rank);
    int slot;
    logic [2*BEATS-1:0] wide;
    logic [BEATS-1:0] part;
    wide = 32'hFFFF << beat_of(start);
    for (int half = 0; half < 2; half++) begin
      slot = slot_of(start + longint'(half) * BURST);
      part = (half == 0) ? wide[15:0] : wide[31:16];
      if (part == 0) continue;
      if (ring_valid[slot][group] != 0 && int'(ring_rank[slot][group]) != rank) continue;
      ring_valid[slot][group] |= part;
      ring_rank[slot][group] = RANK_W'(rank);
    end
  endfunction

  typedef enum int {
    DQS_TOGGLE,
    DQS_PREAMBLE,
    DQS_GLITCH
  } dqs_part_e;

  // a later read's preamble covers the tail of earlier toggles unless seamless_dqs is set
  function automatic void put_dqs(int group, longint beat, bit level, dqs_part_e part);
    int slot;
    int index;
    bit covered;
    slot = slot_of(beat);
    index = beat_of(beat);
    covered = ring_toggle[slot][group][index];
    if (part == DQS_TOGGLE) begin
      ring_dqs[slot][group][index] = level;
      ring_toggle[slot][group][index] = 1'b1;
    end else if (!covered || (part == DQS_PREAMBLE && !chan.seamless_dqs)) begin
      ring_dqs[slot][group][index] = level;
    end
  endfunction

  function automatic void clear_slot(int slot);
    ring_dq[slot] = noise[rng.range(0, NOISE_POOL-1)];
    ring_edge[slot] = noise[rng.range(0, NOISE_POOL-1)];
    ring_dqs[slot] = '0;
    ring_toggle[slot] = '0;
    ring_valid[slot] = '0;
    ring_rank[slot] = '0;
  endfunction

  function automatic void prime();
    rng = new(longint'(chan.seed) * 31 + 7);
    glitch_rng = new(longint'(chan.seed) * 37 + 11);
    for (int l = 0; l < LANES; l++) begin
      lane_noise[l] = 32'h9E37_79B9 ^ (32'(l + 1) * 32'h0101_0127) ^ chan.seed;
      repeat (4) lane_noise[l] = xorshift(lane_noise[l]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_noise[g] = 32'h7F4A_7C15 ^ (32'(g + 1) * 32'h0001_3579) ^ chan.seed;
      repeat (4) group_noise[g] = xorshift(group_noise[g]);
      dqs_noise[g] = 32'h2545_F491 ^ (32'(g + 1) * 32'h0002_4681) ^ chan.seed;
      repeat (4) dqs_noise[g] = xorshift(dqs_noise[g]);
    end
    for (int i = 0; i < NOISE_POOL; i++) begin
      for (int l = 0; l < LANES; l++) noise[i][l] = 16'(rng.next());
    end
    for (int s = 0; s < int'(RING); s++) clear_slot(s);
    feedback_next = '0;
    primed = 1;
  endfunction

  // read data of one lane
  function automatic void place_lane(int rank, int lane, longint base, logic [BEATS-1:0] data);
    int group;
    longint index;
    real offset;
    real width;
    longint start;
    logic [BEATS-1:0] edge_bits;
    bit early;
    group = lane / GROUP_BITS;
    offset = real'(rd_code(rank, lane)) + lane_jitter(lane) -
      chan.true_rd_centre(rank, lane, cycle);
    width = chan.rd_width(rank, lane, int'(vref[rank][group]));
    index = nearest_eye(offset);

    if (real_abs(offset - real'(index * UNIT)) >= width / 2.0) begin
      put_lane(lane, base, 16'(rng.next()), 16'(rng.next()));
      return;
    end

    // a code one UI later sees every bit one beat earlier
    start = base - index;
    if (!slot_ok(start) || !slot_ok(start + BURST - 1)) return;
    if (offset < real'(index * UNIT)) early = 1;
    else if (offset > real'(index * UNIT)) early = 0;
    else early = 1'(rng.next());
    edge_bits = early ? {data[BEATS-2:0], ring_dq[slot_of(start-1)][lane][beat_of(start-1)]} : data;
    put_lane(lane, start, data, edge_bits);
  endfunction

  // dqs, gate and valid beats of one group
  function automatic void place_group(int rank, int group, longint accepted, longint base);
    longint pre_length;
    longint toggle_end;
    longint glitch_start;
    longint origin;
    longint gate;
    longint phase;
    longint first;
    longint last;
    longint position;
    bit burst_glitch;
    longint burst_glitch_start;
    pre_length = longint'(chan.pre_beats) * UNIT;
    toggle_end = pre_length + BURST * UNIT;
    glitch_start = -longint'(chan.glitch_offset) * UNIT;
    origin = (base - longint'(chan.pre_beats)) * UNIT + longint'(chan.dqs_offset[rank][group]) +
        group_jitter(group);
    gate = accepted * BURST * UNIT + re_code(rank, group);

    if (gate >= origin && gate < origin + pre_length) put_valid(group, base, rank);

    // intermittent glitch
    burst_glitch = 0;
    burst_glitch_start = 0;
    if (chan.burst_glitch_percent > 0) begin
      chan.burst_glitch_draws++;
      burst_glitch = glitch_rng.chance(chan.burst_glitch_percent);
      if (burst_glitch) begin
        chan.burst_glitch_count++;
        burst_glitch_start = -longint'(glitch_rng.range(chan.burst_glitch_lead_min,
                                                        chan.burst_glitch_lead_max)) * UNIT;
      end
    end

    phase = longint'(re_fine[rank][group]);
    first = floor_div(origin + glitch_start - phase, UNIT) - 1;
    if (burst_glitch && burst_glitch_start < glitch_start)
      first = floor_div(origin + burst_glitch_start - phase, UNIT) - 1;
    last  = floor_div(origin + toggle_end - phase, UNIT) + 1;
    if (!slot_ok(first) || !slot_ok(last)) return;
    for (longint beat = first; beat <= last; beat++) begin
      position = beat * UNIT + phase - origin + sample_jitter(group);
      if (position >= pre_length && position < toggle_end) begin
        put_dqs(group, beat, floor_div(position - pre_length, UNIT) % 2 == 0, DQS_TOGGLE);
      end else if (position >= 0 && position < pre_length) begin
        put_dqs(group, beat, chan.pre_pattern[int'(position/UNIT)], DQS_PREAMBLE);
      end else if (chan.glitch[rank][group] && position >= glitch_start &&
                   position < glitch_start + longint'(chan.glitch_width)) begin
        put_dqs(group, beat, 1'b1, DQS_GLITCH);
      end else if (burst_glitch && position >= burst_glitch_start &&
                   position < burst_glitch_start + UNIT) begin
        put_dqs(group, beat, 1'b1, DQS_GLITCH);
      end
    end
  endfunction

  function automatic void place_burst(pending_t entry);
    int rank;
    longint accepted;
    longint base;
    rank = int'(entry.cmd.rank);
    accepted = longint'(entry.cmd.cycle);
    base = accepted * BURST + longint'(chan.latency[rank]);
    for (int l = 0; l < LANES; l++) place_lane(rank, l, base, entry.data[l]);
    for (int g = 0; g < GROUPS; g++) place_group(rank, g, accepted, base);
  endfunction

  // write capture at the dram
  function automatic burst_t capture_write(int rank, burst_t sent);
    burst_t data;
    int group;
    longint dqs_shift;
    longint index;
    longint bit_index;
    real offset;
    for (int l = 0; l < LANES; l++) begin
      group = l / GROUP_BITS;
      dqs_shift =
        nearest_eye(real'(wdqs_code(rank, group) - longint'(chan.leveled_wdqs(rank, group))));
      offset = real'(wr_code(rank, l)) + lane_jitter(l) - chan.true_wr_centre(rank, l, cycle);
      index = nearest_eye(offset);
      data[l] = 16'(rng.next());
      if (real_abs(offset - real'(index * UNIT)) < chan.wr_eye_width(rank, l) / 2.0) begin
        for (int b = 0; b < BEATS; b++) begin
          bit_index = longint'(b) + index + dqs_shift;
          if (bit_index >= 0 && bit_index < BURST) data[l][b] = sent[l][int'(bit_index)];
        end
      end
    end
    return data;
  endfunction

  // leveling feedback, random near a transition
  function automatic logic [GROUPS-1:0] strobe_feedback(int rank, logic [1:0] mode);
    logic [GROUPS-1:0] value;
    longint arrival;
    longint distance;
    for (int g = 0; g < GROUPS; g++) begin
      arrival = wdqs_code(rank, g) - longint'(chan.leveled_wdqs(rank, g));
      if (mode == 2'(LEVEL_COARSE)) begin
        value[g] = (arrival > -UNIT) && (arrival < UNIT);
        distance = (arrival < 0) ? -arrival - UNIT : arrival - UNIT;
        if (distance < 0) distance = -distance;
      end else begin
        value[g] = arrival - floor_div(arrival, 2 * UNIT) * 2 * UNIT < UNIT;
        distance = arrival - floor_div(arrival, UNIT) * UNIT;
        if (UNIT - distance < distance) distance = UNIT - distance;
      end
      if (distance < longint'(chan.fb_noise)) value[g] = 1'(rng.next());
      if (chan.fb_stuck[rank][g] >= 0) value[g] = 1'(chan.fb_stuck[rank][g]);
    end
    return value;
  endfunction

  function automatic void take_command();
    int rank;
    feedback_t item;
    rank = int'(cmd.rank);
    if (cmd.kind != CMD_WR) return;
    if (level_mode[rank] != 2'(LEVEL_OFF)) begin
      item.due   = longint'(cmd.cycle) + longint'(chan.fb_delay);
      item.value = strobe_feedback(rank, level_mode[rank]);
      if (item.due <= longint'(cycle))
        report($sformatf("feedback delay %0d too short", chan.fb_delay));
      feedback.push_back(item);
    end else begin
      capture_next = cmd;
      capture_data_next = capture_write(rank, cmd_wdata);
    end
  endfunction

  function automatic void take_burst();
    pending_t entry;
    longint   lead;
    longint   earliest;
    lead = longint'(chan.pre_beats) + longint'(chan.glitch_offset) + MAX_LANE_SHIFT + 1;
    if (chan.burst_glitch_percent > 0 && chan.burst_glitch_lead_max > chan.glitch_offset)
      lead = longint'(chan.pre_beats) + longint'(chan.burst_glitch_lead_max) + MAX_LANE_SHIFT + 1;
    earliest = longint'(burst.cycle) * BURST + longint'(chan.latency[int'(burst.rank)]) - lead;
    entry.due = floor_div(earliest, BURST) - 1;
    entry.cmd = burst;
    entry.data = burst_data;
    pending.push_back(entry);
  endfunction

  function automatic void step();
    int slot;
    capture_next.valid = 1'b0;
    if (chan == null) return;
    if (!primed) prime();

    if (cmd.valid) take_command();
    if (burst.valid) take_burst();

    // bursts are placed just ahead of their first beat, with the codes of that time
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due <= longint'(cycle)) begin
        place_burst(pending[i]);
        pending.delete(i);
        i--;
      end
    end

    slot = slot_of((longint'(cycle) + 1) * BURST);
    dq_next = ring_dq[slot];
    edge_next = ring_edge[slot];
    dqs_next = ring_dqs[slot];
    valid_next = ring_valid[slot];
    rank_next = ring_rank[slot];
    clear_slot(slot_of(longint'(cycle) * BURST));

    while (feedback.size() > 0 && feedback[0].due <= longint'(cycle) + 1) begin
      feedback_next = feedback[0].value;
      void'(feedback.pop_front());
    end
  endfunction

  initial begin
    primed = 0;
    dq_next = '0;
    edge_next = '0;
    dqs_next = '0;
    valid_next = '0;
    rank_next = '0;
    feedback_next = '0;
    capture_next = '0;
    capture_data_next = '0;
    capture = '0;
    wl_fb = '0;
    rd_valid = '0;
  end

  always @(posedge clk) begin
    step();
    rd_dq <= dq_next;
    rd_edge <= edge_next;
    rd_dqs <= dqs_next;
    rd_valid <= valid_next;
    rd_rank <= rank_next;
    wl_fb <= feedback_next;
    capture <= capture_next;
    if (capture_next.valid) capture_data <= capture_data_next;
  end

endmodule
