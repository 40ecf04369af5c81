module gly_eye_lane
  import gly_pkg::*;
#(
    parameter  int CODE_W  = 8,
    localparam int WIDTH_W = CODE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // step control
    input logic              step_start,
    input logic [CODE_W-1:0] snapshot,
    input logic              nominal,
    input logic [CODE_W-1:0] sweep_code,

    // pass results
    input logic              pass_valid,
    input logic [ ERR_W-1:0] pass_err,
    input logic [ THR_W-1:0] err_thresh,
    input logic              count_clear,
    input logic [PASS_W-1:0] majority,
    input logic              evaluate,

    // point close
    input logic close,
    input logic join_stage,
    input logic group_open,
    input logic walk_update,
    input logic side_switch,
    input logic take,
    input logic point_start,

    // shadow value source
    input logic final_codes,
    input logic restore,

    output logic [ CODE_W-1:0] shadow_code,
    output logic               finished,
    output logic               live,
    output logic [WIDTH_W-1:0] width,
    output logic [       31:0] result
);

  localparam logic [CODE_W-1:0] CODE_MAX = '1;
  localparam int STRIDE_W = CODE_W - COARSE_W - 2;
  localparam logic [CODE_W-1:0] SCAN_FIRST = CODE_W'(1) << (STRIDE_W - 1);

  typedef enum logic [1:0] {
    WALK_DOWN,
    WALK_UP,
    WALK_SCAN,
    WALK_DONE
  } walk_e;

  walk_e walk;
  logic [PASS_W-1:0] pass_count;
  logic in_run;
  logic closed;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] left;
  logic [CODE_W-1:0] right;
  logic [CODE_W-1:0] nominal_centre;
  logic [CODE_W-1:0] walk_start;
  logic nominal_open;
  logic anchored;
  logic [CODE_W-1:0] chosen_left;
  logic [CODE_W-1:0] chosen_right;
  logic [CODE_W-1:0] snapshot_code;

  logic verdict;
  logic [CODE_W-1:0] centre;
  logic [CODE_W-1:0] chosen_centre;
  logic [WIDTH_W-1:0] run_width;
  logic [CODE_W-1:0] run_left;
  logic scan_last;

  function automatic logic [CODE_W-1:0] midpoint(input logic [CODE_W-1:0] low,
                                                 input logic [CODE_W-1:0] high);
    return (low >> 1) + (high >> 1) + CODE_W'(low[0] | high[0]);
  endfunction

  assign verdict = pass_count > majority;
  assign centre = midpoint(left, right);
  assign chosen_centre = midpoint(chosen_left, chosen_right);

  // in the nominal sweep the code register holds the left edge of the current run
  assign run_left = in_run ? code : sweep_code;
  assign run_width = in_run ? {1'b0, sweep_code - code} + 1'b1 : WIDTH_W'(1);

  // scan codes sit mid-stride, a quarter UI apart
  assign scan_last = &code[CODE_W-1:STRIDE_W];

  // majority count
  always_ff @(posedge clk) begin
    if (!rst_n || step_start || count_clear) begin
      pass_count <= '0;
    end else if (pass_valid && (pass_err <= err_thresh)) begin
      pass_count <= pass_count + 1'b1;
    end
  end

  // sweep, scan and walk
  always_ff @(posedge clk) begin
    if (!rst_n || step_start) begin
      walk <= WALK_DONE;
      in_run <= 1'b0;
      closed <= 1'b0;
      live <= 1'b0;
      width <= '0;
      code <= '0;
      left <= '0;
      right <= '0;
      walk_start <= '0;
    end else if (evaluate && nominal) begin
      in_run <= verdict;
      if (verdict) begin
        code <= run_left;
        if (run_width > width) begin
          left  <= run_left;
          right <= sweep_code;
          width <= run_width;
        end
      end
    end else if (evaluate) begin
      case (walk)
        WALK_SCAN: begin
          if (verdict) begin
            walk_start <= code;
            code <= code - 1'b1;
            walk <= WALK_DOWN;
          end else if (scan_last) begin
            closed <= 1'b1;
            walk   <= WALK_DONE;
          end else begin
            code[CODE_W-1:STRIDE_W] <= code[CODE_W-1:STRIDE_W] + 1'b1;
          end
        end
        WALK_DOWN: begin
          if (!verdict && code == walk_start) begin
            closed <= 1'b1;
            walk   <= WALK_DONE;
          end else if (!verdict || code == '0) begin
            left <= verdict ? '0 : code + 1'b1;
            if (walk_start == CODE_MAX) begin
              right <= CODE_MAX;
              walk  <= WALK_DONE;
              code  <= walk_start;
            end else begin
              code <= walk_start + 1'b1;
              walk <= WALK_UP;
            end
          end else begin
            code <= code - 1'b1;
          end
        end
        WALK_UP: begin
          if (!verdict || code == CODE_MAX) begin
            right <= verdict ? CODE_MAX : code - 1'b1;
            walk  <= WALK_DONE;
            code  <= walk_start;
          end else begin
            code <= code + 1'b1;
          end
        end
        default: ;
      endcase
    end else if (close) begin
      if (nominal) begin
        live <= width != '0;
      end else begin
        width <= closed ? '0 : {1'b0, right - left} + 1'b1;
      end
    end else if (join_stage) begin
      if (!nominal && width != '0 && group_open) begin
        live <= 1'b1;
      end
    end else if (walk_update) begin
      if (nominal) begin
        walk_start <= centre;
      end else if (side_switch) begin
        walk_start <= nominal_centre;
      end else if (live && !closed) begin
        walk_start <= centre;
      end
    end else if (point_start) begin
      closed <= 1'b0;
      walk   <= anchored ? WALK_DOWN : WALK_SCAN;
      code   <= anchored ? walk_start : SCAN_FIRST;
    end
  end

  // start codes for the next point, a lane without one scans
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal_centre <= '0;
      nominal_open <= 1'b0;
      anchored <= 1'b0;
    end else if (walk_update) begin
      if (nominal) begin
        nominal_centre <= centre;
        nominal_open <= live;
        anchored <= live;
      end else if (side_switch) begin
        anchored <= nominal_open;
      end else if (live && !closed) begin
        anchored <= 1'b1;
      end
    end
  end

  // edges at the chosen point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_left  <= '0;
      chosen_right <= '0;
    end else if (take) begin
      chosen_left  <= left;
      chosen_right <= right;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_code <= '0;
    end else if (step_start) begin
      snapshot_code <= snapshot;
    end
  end

  // outputs
  assign finished = walk == WALK_DONE;

  always_comb begin
    if (restore || (final_codes && !live)) begin
      shadow_code = snapshot_code;
    end else if (final_codes) begin
      shadow_code = chosen_centre;
    end else if (nominal) begin
      shadow_code = sweep_code;
    end else begin
      shadow_code = code;
    end
  end

  always_comb begin
    result = '0;
    if (live) begin
      result[8:0]   = 9'(chosen_left);
      result[17:9]  = 9'(chosen_right);
      result[26:18] = 9'(chosen_centre);
      result[29:27] = LRES_CENTRED;
    end else begin
      result[29:27] = LRES_FAILED;
    end
  end

endmodule
