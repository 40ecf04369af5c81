package gly_lvl_tb_pkg;

  // xorshift64*, so every simulator gives the same stimulus for a seed
  class gly_lvl_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 1;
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
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic int floor_div(int value, int divisor);
    int quotient;
    quotient = value / divisor;
    if ((value % divisor != 0) && (value < 0)) quotient--;
    return quotient;
  endfunction

  function automatic int floor_mod(int value, int divisor);
    return value - floor_div(value, divisor) * divisor;
  endfunction

  typedef bit [31:0] window_set_t[];

  typedef enum int {
    FB_NORMAL,
    FB_NONE,
    FB_STUCK,
    FB_SYNTH
  } feedback_e;

  // strobe arrival, DQS preamble and their noise, per group
  class gly_lvl_chan;
    int groups;
    int ui;
    gly_lvl_rng rng;

    // leveling
    int flyby[];
    feedback_e fb_kind[];
    int fb_noise;

    // synthetic feedback, hits per coarse position and a periodic fine response
    bit [3:0] synth_hits[];
    int synth_rise[];
    int synth_period;
    int synth_width;

    // gate
    int shift;
    int dqs_offset[];
    bit dqs_missing[];
    bit glitch[];
    bit glitch_steady[];
    bit trailing;
    int glitch_chance;
    int glitch_offset;
    int glitch_width;
    int jitter;
    int grain;
    bit sample_jitter;
    int pre_beats;
    bit [15:0] pre_pattern;

    function new(int group_count, int fine_w, gly_lvl_rng source);
      groups = group_count;
      ui = 1 << fine_w;
      rng = source;
      flyby = new[groups];
      fb_kind = new[groups];
      synth_hits = new[groups];
      synth_rise = new[groups];
      synth_period = ui;
      synth_width = ui / 2;
      dqs_offset = new[groups];
      dqs_missing = new[groups];
      glitch = new[groups];
      glitch_steady = new[groups];
      fb_noise = 2;
      shift = 0;
      trailing = 0;
      glitch_chance = 100;
      glitch_offset = 3;
      glitch_width = ui / 2;
      jitter = 0;
      grain = 1;
      sample_jitter = 0;
      pre_beats = 4;
      pre_pattern = 16'b0100;
      for (int g = 0; g < groups; g++) begin
        flyby[g] = 0;
        fb_kind[g] = FB_NORMAL;
        dqs_offset[g] = 0;
        dqs_missing[g] = 0;
        glitch[g] = 0;
        glitch_steady[g] = 0;
      end
    endfunction

    function int leveled(int g);
      return ui / 2 + flyby[g];
    endfunction

    // coarse mode is 1 within one UI of the edge, fine mode is the CK level
    function bit feedback(int g, int code, bit fine);
      int arrival;
      int distance;
      bit level;
      if (fb_kind[g] == FB_NONE) return 0;
      if (fb_kind[g] == FB_STUCK) return 1;
      if (fb_kind[g] == FB_SYNTH) begin
        if (!fine) return synth_hits[g][floor_div(code, ui)%4];
        return floor_mod(code - synth_rise[g], synth_period) < synth_width;
      end
      arrival = code - leveled(g);
      if (!fine) begin
        level = (arrival > -ui) && (arrival < ui);
        distance = (arrival < 0) ? -arrival - ui : arrival - ui;
        if (distance < 0) distance = -distance;
      end else begin
        level = floor_mod(arrival, 2 * ui) < ui;
        distance = floor_mod(arrival, ui);
        if (ui - distance < distance) distance = ui - distance;
      end
      if (distance < fb_noise) level = rng.chance(50);
      return level;
    endfunction

    function int first_rise();
      for (int i = 0; i < pre_beats; i++) if (pre_pattern[i]) return i;
      return pre_beats;
    endfunction

    function bit [31:0] gate_pattern(int length);
      bit [31:0] pattern;
      pattern = '0;
      for (int i = 0; i < length && i < 32; i++) begin
        if (i < pre_beats) pattern[i] = pre_pattern[i];
        else if (i < pre_beats + 16) pattern[i] = ((i - pre_beats) % 2) == 0;
      end
      return pattern;
    endfunction

    // The preamble starts shift beats after the window's first beat. DQS offset
    // and jitter are counted in grains, grain of them to a fine step.
    function bit [31:0] dqs_window(int g, int re_code);
      bit [31:0] window;
      int phase;
      int origin;
      int noise;
      int position;
      int index;
      bit glitch_now;
      window = '0;
      if (dqs_missing[g]) return window;
      glitch_now = glitch[g] && (glitch_steady[g] || rng.chance(glitch_chance));
      phase = floor_mod(re_code, ui);
      origin = shift * ui * grain + dqs_offset[g];
      noise = rng.range(-jitter, jitter);
      for (int b = 0; b < 32; b++) begin
        if (sample_jitter) noise = rng.range(-jitter, jitter);
        position = (b * ui + phase) * grain - origin - noise;
        index = floor_div(position, ui * grain);
        if (position >= 0 && index < pre_beats) begin
          window[b] = pre_pattern[index];
        end else if (index >= pre_beats && index < pre_beats + 16) begin
          window[b] = ((index - pre_beats) % 2) == 0;
        end else if (trailing && index >= pre_beats + 16 && index < pre_beats + 32) begin
          // the toggles of a back-to-back read one clock later
          window[b] = ((index - pre_beats - 16) % 2) == 0;
        end else if (glitch_now && position >= -glitch_offset * ui * grain &&
                     position < (-glitch_offset * ui + glitch_width) * grain) begin
          window[b] = 1'b1;
        end
      end
      return window;
    endfunction

    // receive-enable code of the preamble's rising edge for window base beat base, in grains
    function int gate_edge(int g, int base);
      return (base + shift + first_rise()) * ui * grain + dqs_offset[g];
    endfunction
  endclass

  typedef enum int {
    R_COARSE,
    R_MID,
    R_BEAT,
    R_SWEEP,
    R_END
  } ref_stage_e;

  // the training rules, position by position, from what the channel returned
  class gly_lvl_ref;
    int groups;
    int ui;
    int limit;
    bit gate;
    int strobes;
    int stable;
    int reads;
    int fraction;
    int base;
    int pattern_length;
    bit [31:0] pattern;

    ref_stage_e stage;
    int coarse_index;
    int half;
    int snapshot[];
    int code[];
    bit live[];
    bit [3:0] hits[];
    bit clean[][2];
    int offset[][2];
    int low[];
    int high[];
    int centre[];
    bit votes[][$];
    int vote_codes[][$];
    int result[];
    bit ok[];

    function new(int group_count, int fine_w);
      groups = group_count;
      ui = 1 << fine_w;
      snapshot = new[groups];
      code = new[groups];
      live = new[groups];
      hits = new[groups];
      clean = new[groups];
      offset = new[groups];
      low = new[groups];
      high = new[groups];
      centre = new[groups];
      votes = new[groups];
      vote_codes = new[groups];
      result = new[groups];
      ok = new[groups];
    endfunction

    function void start(bit is_gate, int snapshot_codes[]);
      gate = is_gate;
      limit = gate ? (1 << (10 + $clog2(ui))) - 1 : 4 * ui - 1;
      coarse_index = 0;
      half = 0;
      stage = gate ? R_BEAT : R_COARSE;
      for (int g = 0; g < groups; g++) begin
        snapshot[g] = snapshot_codes[g];
        live[g] = 1;
        hits[g] = '0;
        clean[g] = '{0, 0};
        offset[g] = '{0, 0};
        votes[g].delete();
        vote_codes[g].delete();
        ok[g] = 0;
        result[g] = snapshot[g];
        code[g] = gate ? base * ui : 0;
      end
    endfunction

    function gly_pkg::job_kind_e job();
      case (stage)
        R_MID:   return gly_pkg::JOB_TABLE;
        R_BEAT:  return gly_pkg::JOB_GATE;
        R_SWEEP: return gate ? gly_pkg::JOB_GATE : gly_pkg::JOB_STROBE;
        default: return gly_pkg::JOB_STROBE;
      endcase
    endfunction

    function int clip(int value);
      if (value < 0) return 0;
      if (value > limit) return limit;
      return value;
    endfunction

    // first match of the whole pattern, -1 when none
    function int match_offset(bit [31:0] window);
      bit usable;
      usable = pattern_length >= 1 && pattern_length <= 32;
      if (usable) usable = ({32'd0, pattern} & ((64'd1 << pattern_length) - 1)) != 0;
      if (!usable) return -1;
      for (int o = 0; o + pattern_length <= 32; o++) begin
        bit same;
        same = 1;
        for (int i = 0; i < pattern_length; i++) if (window[o+i] != pattern[i]) same = 0;
        if (same) return o;
      end
      return -1;
    endfunction

    function bit same_match(bit [31:0] window, bit [31:0] first, int from, int length);
      for (int i = from; i < from + length && i < 32; i++) if (window[i] != first[i]) return 0;
      return 1;
    endfunction

    function int rise();
      for (int i = 0; i < pattern_length && i < 32; i++) if (pattern[i]) return i;
      return 0;
    endfunction

    function void open_windows();
      for (int g = 0; g < groups; g++) begin
        int middle;
        if (gate) begin
          int expected[2];
          for (int p = 0; p < 2; p++)
          expected[p] = (base + offset[g][p] + rise()) * ui + p * ui / 2 - ui / 2;
          live[g] = live[g] && (clean[g][0] || clean[g][1]);
          if (clean[g][0] && (!clean[g][1] || expected[0] <= expected[1])) middle = expected[0];
          else middle = expected[1];
        end else begin
          int best_length;
          int best_sum;
          best_length = 0;
          best_sum = 0;
          for (int first = 0; first < 4; first++) begin
            for (int last = first; last < 4 && hits[g][last]; last++) begin
              if (last - first + 1 > best_length) begin
                best_length = last - first + 1;
                best_sum = first + last;
              end
            end
          end
          live[g] = best_length > 0;
          middle  = best_sum * ui / 2;
        end
        low[g] = clip(middle - ui);
        high[g] = clip(middle + ui);
        centre[g] = clip(middle);
        code[g] = live[g] ? low[g] : snapshot[g];
      end
    endfunction

    function bit any_live();
      foreach (live[g]) if (live[g]) return 1;
      return 0;
    endfunction

    // counted rising edges, nearest the centre and then the lower code
    function void finish();
      int need;
      need = (stable == 0) ? 1 : stable;
      for (int g = 0; g < groups; g++) begin
        int best;
        int best_distance;
        best = -1;
        best_distance = 0;
        if (stage == R_SWEEP && live[g]) begin
          int n;
          n = votes[g].size();
          for (int i = need; i < n; i++) begin
            bit low_before;
            int ones;
            int zeros;
            bit counted;
            if (!votes[g][i]) continue;
            low_before = 1;
            for (int k = i - need; k < i; k++) if (votes[g][k]) low_before = 0;
            if (!low_before) continue;
            ones = 0;
            zeros = 0;
            counted = 0;
            for (int j = i; j < n; j++) begin
              if (votes[g][j]) begin
                ones++;
                zeros = 0;
                if (ones == need) begin
                  counted = 1;
                  break;
                end
              end else begin
                zeros++;
                ones = 0;
                if (zeros == need) break;
              end
            end
            if (counted) begin
              int distance;
              distance = vote_codes[g][i] - centre[g];
              if (distance < 0) distance = -distance;
              if (best < 0 || distance < best_distance) begin
                best = vote_codes[g][i];
                best_distance = distance;
              end
            end
          end
        end
        ok[g] = best >= 0;
        if (!ok[g]) result[g] = snapshot[g];
        else if (gate) result[g] = (best > fraction) ? best - fraction : 0;
        else result[g] = best;
        code[g] = result[g];
      end
      stage = R_END;
    endfunction

    function void sweep_step();
      bit more;
      more = 0;
      for (int g = 0; g < groups; g++) begin
        if (live[g] && code[g] < high[g]) begin
          code[g]++;
          more = 1;
        end
      end
      if (!more) finish();
    endfunction

    function bit majority(int ones, int total);
      return ones > total / 2;
    endfunction

    // one leveling position, ones counted per group over the strobes
    function void take_strobes(int ones[]);
      case (stage)
        R_COARSE: begin
          for (int g = 0; g < groups; g++) hits[g][coarse_index] = majority(ones[g], strobes);
          if (coarse_index < 3) begin
            coarse_index++;
            foreach (code[g]) code[g] = coarse_index * ui;
          end else begin
            open_windows();
            if (any_live()) stage = R_MID;
            else finish();
          end
        end
        R_SWEEP: begin
          for (int g = 0; g < groups; g++) begin
            if (live[g] && (votes[g].size() == 0 || vote_codes[g][$] != code[g])) begin
              votes[g].push_back(majority(ones[g], strobes));
              vote_codes[g].push_back(code[g]);
            end
          end
          sweep_step();
        end
        default: ;
      endcase
    endfunction

    function void take_mid();
      stage = R_SWEEP;
    endfunction

    // one gate position, every read's window per group
    function void take_reads(window_set_t windows[$]);
      case (stage)
        R_BEAT: begin
          for (int g = 0; g < groups; g++) begin
            int first;
            bit same;
            first = (windows.size() > 0) ? match_offset(windows[0][g]) : -1;
            same  = first >= 0;
            foreach (windows[r])
            if (same && !same_match(windows[r][g], windows[0][g], first, pattern_length)) same = 0;
            clean[g][half]  = same;
            offset[g][half] = first;
          end
          if (half == 0) begin
            half = 1;
            foreach (code[g]) code[g] = base * ui + ui / 2;
          end else begin
            open_windows();
            if (any_live()) stage = R_SWEEP;
            else finish();
          end
        end
        R_SWEEP: begin
          for (int g = 0; g < groups; g++) begin
            int beat;
            int ones;
            if (!live[g] || (votes[g].size() > 0 && vote_codes[g][$] == code[g])) continue;
            beat = floor_div(code[g], ui) - base;
            ones = 0;
            foreach (windows[r]) if (beat >= 0 && beat < 32 && windows[r][g][beat]) ones++;
            votes[g].push_back(majority(ones, reads));
            vote_codes[g].push_back(code[g]);
          end
          sweep_step();
        end
        default: ;
      endcase
    endfunction
  endclass

endpackage
