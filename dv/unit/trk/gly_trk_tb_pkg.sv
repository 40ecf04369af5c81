package gly_trk_tb_pkg;

  localparam int MAX_BITS = 8;
  localparam longint ONE = 64'sd65536;
  localparam longint HALF = 64'sd32768;
  localparam longint RATE_LIMIT = 64'sd524287;
  localparam int MIN_VOTES = 16;
  localparam int VOTE_MAX = 8191;
  localparam int VOTE_MIN = -8192;
  localparam int TOTAL_MAX = 16383;

  typedef struct {
    int rank;
    int group;
    int value[MAX_BITS];
    int low[MAX_BITS];
    int high[MAX_BITS];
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

  // read loop estimate of one lane, written from the specification
  typedef struct {
    longint phase;
    longint rate;
    int last;
    int target;
  } pi_result_t;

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

  // mode 0 tracking, 1 settle round, 2 settle hand-off; move is the settle decision
  function automatic pi_result_t pi_update(longint phase, longint rate, int last, int votes,
                                           int total, int active, int dt, int kp, int ki, int lead,
                                           int mode, int move, int code_w);
    pi_result_t result;
    longint predicted;
    longint measured;
    longint innovation;
    longint sum;
    bit counted;
    predicted = phase + floor_shift(rate * longint'(dt), 8);
    if (mode == 1)
      measured = longint'(active + move) * ONE + ((votes > 0) ? HALF : 0) -
        ((votes < 0) ? HALF : 0);
    else measured = longint'(active) * ONE + limit(floor_shift(longint'(votes) * ONE, kp), 2 * ONE);
    counted = (mode != 2) && (total >= MIN_VOTES) && ((mode == 1) || (active == last));
    innovation = counted ? measured - predicted : 0;
    result.phase = limit(predicted + floor_shift(innovation, 1), (64'sd1 << (code_w + 17)) - 1);
    result.rate = limit(rate + floor_shift(innovation * 256, ki), RATE_LIMIT);
    result.last = active + move;
    if (mode == 2) lead = 0;
    sum = result.phase + floor_shift(result.rate * longint'(lead), 8) + HALF;
    result.target = int'(floor_shift(sum, 16));
    return result;
  endfunction

  // settle decision of one lane: +1, -1 or 0
  function automatic int settle_move(int diff, int total, int code, int code_max);
    int size;
    if (total < MIN_VOTES) return 0;
    size = (diff < 0) ? -diff : diff;
    if (4 * size < total) return 0;
    if (diff > 0 && code < code_max) return 1;
    if (diff < 0 && code > 0) return -1;
    return 0;
  endfunction

  // write loop rate of one group, 2^-20 count per clock
  function automatic longint osc_rate(longint rate, int count, int last, int dt, int shift,
                                      bit hold);
    longint innovation;
    if (hold) return rate;
    innovation = longint'(count - last) * (64'sd1 << 20) - rate * longint'(dt);
    return limit(rate + floor_shift(innovation, shift), RATE_LIMIT);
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
