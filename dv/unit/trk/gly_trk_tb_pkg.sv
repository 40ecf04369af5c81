package gly_trk_tb_pkg;

  localparam int MAX_BITS = 8;
  localparam longint ONE = 64'sd65536;
  localparam longint HALF = 64'sd32768;
  localparam longint RATE_LIMIT = 64'sd524287;
  localparam int VOTE_MAX = 8191;
  localparam int VOTE_MIN = -8192;
  localparam int TOTAL_MAX = 16383;

  typedef struct {
    int rank;
    int group;
    int value[MAX_BITS];
    int low[MAX_BITS];
    int high[MAX_BITS];
    int limit;
  } group_write_t;

  typedef struct {
    longint cycle;
    int kind;
    int rank;
    int tbl_start;
    int tbl_count;
    int count;
  } job_log_t;

  // xorshift64*, repeatable across simulators
  class tb_rng;
    local bit [63:0] state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (3) void'(next());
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
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic longint floor_shift(longint value, int shift);
    longint divisor;
    longint quotient;
    divisor  = 64'sd1 << shift;
    quotient = value / divisor;
    if ((value % divisor != 0) && (value < 0)) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic longint limit(longint value, longint bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  // read loop, written from the specification: innovation of one lane, where
  // a settle pass takes a saturated centre at least two steps from the code
  function automatic longint pi_innovation(longint predicted, longint rate, int diff, int total,
                                           int active, int age, int gain, int votes, bit settle);
    longint measured;
    longint innovation;
    bit saturated;
    saturated = 8 * ((diff < 0) ? -diff : diff) >= 7 * total;
    measured = longint'(active) * ONE + floor_shift(longint'(diff) * longint'(gain) * 4096, votes);
    if (settle && saturated && (gain < 32))
      measured += ((diff < 0) ? -1 : 1) * longint'(32 - gain) * 4096;
    innovation = measured - predicted + floor_shift(rate * longint'(age), 8);
    if (saturated && (diff > 0) && (innovation < 0)) return 0;
    if (saturated && (diff < 0) && (innovation > 0)) return 0;
    return innovation;
  endfunction

  // reciprocal of the full-lane count, eight fraction bits
  function automatic longint reciprocal(int count);
    int table_q[8] = '{256, 128, 85, 64, 51, 43, 37, 32};
    if (count < 1 || count > 8) return 0;
    return longint'(table_q[count-1]);
  endfunction

  // target of one lane from its phase and the group lead
  function automatic int pi_target(longint phase, longint forward, int dir_min);
    longint value;
    longint threshold;
    value = phase + forward;
    threshold = longint'(dir_min) * 4096;
    if ((dir_min != 0) && (forward >= threshold)) return int'(floor_shift(value + ONE - 1, 16));
    if ((dir_min != 0) && (forward <= -threshold)) return int'(floor_shift(value, 16));
    return int'(floor_shift(value + HALF, 16));
  endfunction

  // write loop rate of one group, 2^-20 count per clock, a gap longer than
  // 2^shift divided by the power of two at or above it
  function automatic longint osc_rate(longint rate, int count, int last, int dt, int shift,
                                      bit hold);
    longint innovation;
    int gap_shift;
    if (hold) return rate;
    gap_shift = shift;
    while (longint'(dt) > (64'sd1 << gap_shift)) gap_shift++;
    innovation = longint'(count - last) * (64'sd1 << 20) - rate * longint'(dt);
    return limit(rate + floor_shift(innovation, gap_shift), RATE_LIMIT);
  endfunction

  // write correction in fine steps, extrapolated over span clocks, rounded toward
  // the drift once the rate is sure and to nearest before
  function automatic int osc_correction(int count, int baseline, longint rate, int span, int gain,
                                        int code_w);
    longint number;
    longint corr;
    longint bias;
    number = longint'(count - baseline) * 16 + floor_shift(rate * longint'(span), 16);
    if (rate > -256 && rate < 256) bias = 2048;
    else if ((rate > 0) == (gain >= 0)) bias = 4095;
    else bias = 0;
    corr = floor_shift(number * longint'(gain) + bias, 12);
    return int'(limit(corr, (64'sd1 << code_w) - 1));
  endfunction

endpackage
