package gly_eye_tb_pkg;

  // xorshift64*, so every simulator gives the same stimulus for a seed
  class gly_eye_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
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

  // lane eyes per Vref point, an inclusive code interval and an optional second one
  class gly_eye_channel;
    int lanes;
    int points;
    int low[][];
    int high[][];
    int island_low[][];
    int island_high[][];

    function new(int lane_count, int point_count);
      lanes = lane_count;
      points = point_count;
      low = new[lanes];
      high = new[lanes];
      island_low = new[lanes];
      island_high = new[lanes];
      for (int l = 0; l < lanes; l++) begin
        low[l] = new[points];
        high[l] = new[points];
        island_low[l] = new[points];
        island_high[l] = new[points];
        for (int q = 0; q < points; q++) begin
          low[l][q] = 1;
          high[l][q] = 0;
          island_low[l][q] = 1;
          island_high[l][q] = 0;
        end
      end
    endfunction

    function void set_eye(int lane, int point, int eye_low, int eye_high);
      low[lane][point]  = eye_low;
      high[lane][point] = eye_high;
    endfunction

    function void set_centred(int lane, int point, int centre, int width);
      low[lane][point]  = centre - width / 2;
      high[lane][point] = centre - width / 2 + width - 1;
    endfunction

    function bit opens(int lane, int point, int code);
      return (code >= low[lane][point] && code <= high[lane][point]) ||
          (code >= island_low[lane][point] && code <= island_high[lane][point]);
    endfunction
  endclass

  // expected behaviour of one eye step, computed from the channel alone
  class gly_eye_ref;
    int lanes;
    int groups;
    int group_bits;
    int code_max;
    int stride;
    int scan_steps;
    int count;
    int nominal;
    bit write_eye;
    gly_eye_channel channel;

    int order[$];
    int positions[$];
    int path[][][$];
    int rest[][];

    bit live[];
    bit visited[];
    int visit_of[];
    int left[][];
    int right[][];
    int width[][];
    int narrow[][];
    int live_count[][];
    int last_join[];
    int chosen[];
    bit group_dead[];
    bit any_failed;

    // the code range spans four UI and a scan steps a quarter UI
    function new(gly_eye_channel eyes, int group_count, int bits, int top_code);
      channel = eyes;
      groups = group_count;
      group_bits = bits;
      lanes = group_count * bits;
      code_max = top_code;
      scan_steps = 16;
      stride = (top_code + 1) / scan_steps;
    endfunction

    function int centre_of(int low_edge, int high_edge);
      return (low_edge + high_edge + 1) / 2;
    endfunction

    function int point_centre(int lane, int point);
      return centre_of(left[lane][point], right[lane][point]);
    endfunction

    function int code_at(int visit, int position, int lane);
      if (order[visit] == nominal) return position;
      if (position < path[visit][lane].size()) return path[visit][lane][position];
      return rest[visit][lane];
    endfunction

    // edges of the passing run that holds a code already tested and passing
    function void walk_out(int visit, int point, int lane, int s);
      int x;
      int y;
      x = s;
      while (x > 0 && channel.opens(lane, point, x - 1)) x--;
      y = s;
      while (y < code_max && channel.opens(lane, point, y + 1)) y++;
      for (int c = s - 1; c >= 0 && c >= x - 1; c--) path[visit][lane].push_back(c);
      if (s < code_max) begin
        for (int c = s + 1; c <= code_max && c <= y + 1; c++) path[visit][lane].push_back(c);
      end
      left[lane][point] = x;
      right[lane][point] = y;
      width[lane][point] = y - x + 1;
      rest[visit][lane] = s;
    endfunction

    function void search(int visit, int point, int lane, int s);
      path[visit][lane].push_back(s);
      rest[visit][lane] = s;
      width[lane][point] = 0;
      if (channel.opens(lane, point, s)) walk_out(visit, point, lane, s);
    endfunction

    function void scan(int visit, int point, int lane);
      width[lane][point] = 0;
      for (int k = 0; k < scan_steps; k++) begin
        int c;
        c = k * stride + stride / 2;
        path[visit][lane].push_back(c);
        rest[visit][lane] = c;
        if (channel.opens(lane, point, c)) begin
          walk_out(visit, point, lane, c);
          return;
        end
      end
    endfunction

    function void run(int point_count, int nominal_point, bit write);
      int points;
      int walk[$];
      int walk_start[];
      bit anchored[];
      bit nominal_open[];

      count = point_count;
      nominal = nominal_point;
      write_eye = write;
      points = channel.points;
      order.delete();
      positions.delete();
      live = new[lanes];
      anchored = new[lanes];
      nominal_open = new[lanes];
      visited = new[points];
      visit_of = new[points];
      left = new[lanes];
      right = new[lanes];
      width = new[lanes];
      walk_start = new[lanes];
      for (int l = 0; l < lanes; l++) begin
        left[l]  = new[points];
        right[l] = new[points];
        width[l] = new[points];
      end

      // full sweep at the nominal point
      for (int l = 0; l < lanes; l++) begin
        int run_length;
        int best;
        run_length = 0;
        best = 0;
        for (int c = 0; c <= code_max; c++) begin
          if (channel.opens(l, nominal, c)) begin
            run_length++;
            if (run_length > best) begin
              best = run_length;
              left[l][nominal] = c - run_length + 1;
              right[l][nominal] = c;
            end
          end else begin
            run_length = 0;
          end
        end
        width[l][nominal] = best;
        live[l] = best > 0;
        nominal_open[l] = live[l];
        anchored[l] = live[l];
        if (live[l]) walk_start[l] = point_centre(l, nominal);
      end
      order.push_back(nominal);
      positions.push_back(code_max + 1);
      visited[nominal] = 1;
      visit_of[nominal] = 0;

      // outward walk, lanes without a start code scan
      if (!write_eye) begin
        for (int q = nominal - 1; q >= 0; q--) walk.push_back(q);
        for (int q = nominal + 1; q < count; q++) walk.push_back(q);
      end
      path = new[walk.size() + 1];
      rest = new[walk.size() + 1];
      path[0] = new[lanes];
      rest[0] = new[lanes];
      last_join = new[groups];
      foreach (walk[v]) begin
        int q;
        int longest;
        q = walk[v];
        if (v > 0 && q == nominal + 1) begin
          for (int l = 0; l < lanes; l++) begin
            anchored[l] = nominal_open[l];
            if (nominal_open[l]) walk_start[l] = point_centre(l, nominal);
          end
        end
        path[v+1] = new[lanes];
        rest[v+1] = new[lanes];
        longest = 0;
        for (int l = 0; l < lanes; l++) begin
          if (anchored[l]) search(v + 1, q, l, walk_start[l]);
          else scan(v + 1, q, l);
          if (path[v+1][l].size() > longest) longest = path[v+1][l].size();
        end

        // a closed lane joins where it and every live lane of its group are open
        for (int g = 0; g < groups; g++) begin
          bit group_open;
          bit joins[$];
          group_open = 1;
          for (int b = 0; b < group_bits; b++) begin
            int l;
            l = g * group_bits + b;
            if (live[l] && width[l][q] == 0) group_open = 0;
          end
          for (int b = 0; b < group_bits; b++) begin
            int l;
            l = g * group_bits + b;
            joins.push_back(group_open && !live[l] && width[l][q] != 0);
          end
          foreach (joins[b]) begin
            if (joins[b]) begin
              live[g*group_bits+b] = 1;
              last_join[g] = v + 1;
            end
          end
        end
        for (int l = 0; l < lanes; l++) begin
          if (live[l] && width[l][q] != 0) begin
            anchored[l]   = 1;
            walk_start[l] = point_centre(l, q);
          end
        end
        order.push_back(q);
        positions.push_back(longest);
        visited[q] = 1;
        visit_of[q] = v + 1;
      end

      // final eye map, a closed lane counts as width 0
      narrow = new[groups];
      live_count = new[groups];
      chosen = new[groups];
      group_dead = new[groups];
      any_failed = 0;
      for (int l = 0; l < lanes; l++) any_failed |= !live[l];
      for (int g = 0; g < groups; g++) begin
        narrow[g] = new[points];
        live_count[g] = new[points];
        for (int q = 0; q < points; q++) begin
          int smallest;
          int alive;
          alive = 0;
          smallest = 1 << 30;
          for (int b = 0; b < group_bits; b++) begin
            int l;
            l = g * group_bits + b;
            if (!live[l]) continue;
            alive++;
            if (width[l][q] < smallest) smallest = width[l][q];
          end
          live_count[g][q] = alive;
          narrow[g][q] = (alive == 0) ? 0 : smallest;
        end
        group_dead[g] = live_count[g][nominal] == 0;
      end

      // choice over every visited point, compared as a whole
      for (int g = 0; g < groups; g++) begin
        int best;
        best = nominal;
        for (int q = 0; q < points; q++) begin
          int distance;
          int best_distance;
          if (!visited[q]) continue;
          distance = (q > nominal) ? q - nominal : nominal - q;
          best_distance = (best > nominal) ? best - nominal : nominal - best;
          if (narrow[g][q] > narrow[g][best] ||
              (narrow[g][q] == narrow[g][best] && distance < best_distance) ||
              (narrow[g][q] == narrow[g][best] && distance == best_distance && q < best)) begin
            best = q;
          end
        end
        chosen[g] = best;
      end
    endfunction

    // a point visited before the group's last join is written twice
    function int map_writes(int group, int point);
      if (!visited[point]) return 0;
      return (visit_of[point] < last_join[group]) ? 2 : 1;
    endfunction

    function int total_positions();
      int total;
      total = 0;
      foreach (positions[v]) total += positions[v];
      return total;
    endfunction
  endclass

endpackage
