module gly_lvl_gate
  import gly_pkg::*;
#(
    parameter  int FINE_W   = 6,
    localparam int WINDOW   = 2 * BEATS,
    localparam int OFFSET_W = $clog2(WINDOW),
    localparam int SPAN_W   = RE_COARSE_W + FINE_W + 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          step_clear,
    input  logic                          position_clear,
    input  logic                          half,
    input  logic                          beat_read,
    input  logic                          sweep_read,
    input  logic        [     WINDOW-1:0] window,
    input  logic        [     WINDOW-1:0] pattern,
    input  logic        [     WINDOW-1:0] pattern_mask,
    input  logic                          search_step,
    input  logic                          search_usable,
    input  logic        [   OFFSET_W-1:0] search_offset,
    input  logic        [RE_COARSE_W-1:0] base,
    input  logic        [   OFFSET_W-1:0] rise,
    input  logic        [RE_COARSE_W-1:0] target_beat,
    output logic        [            1:0] clean,
    output logic signed [     SPAN_W-1:0] centre,
    output logic                          dqs_valid,
    output logic                          dqs_bit
);

  localparam int HALF = 2 ** (FINE_W - 1);
  localparam int SUM_W = RE_COARSE_W + 2;

  logic [WINDOW-1:0] first_window;
  logic [WINDOW-1:0] agree;
  logic loaded;
  logic found;
  logic mismatch;
  logic hit;
  logic [1:0][OFFSET_W-1:0] offset;
  logic [RE_COARSE_W:0] beat;
  logic [OFFSET_W-1:0] sample_beat;
  logic sample_inside;
  logic half_lower;
  logic use_zero;
  logic [SUM_W-1:0] beat_sum;

  // the first read is kept and later reads only clear the bits where they differ from it
  always_ff @(posedge clk) begin
    if (beat_read && !loaded) begin
      first_window <= window;
      agree <= '1;
    end else if (beat_read) begin
      agree <= agree & ~(window ^ first_window);
    end else if (search_step) begin
      first_window <= first_window >> 1;
      agree <= agree >> 1;
    end
  end

  // one offset per clock, both vectors shifted so that bit 0 is the offset under test
  // zeros shift into agree, so an offset whose pattern runs past the window is never clean
  assign mismatch = |((first_window ^ pattern) & pattern_mask);
  assign hit = search_usable && loaded && !found && !mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n || step_clear) begin
      clean  <= '0;
      loaded <= 1'b0;
      found  <= 1'b0;
    end else if (position_clear) begin
      clean[half] <= 1'b0;
      loaded <= 1'b0;
      found <= 1'b0;
    end else if (beat_read) begin
      loaded <= 1'b1;
    end else if (search_step && hit) begin
      found <= 1'b1;
      clean[half] <= (agree & pattern_mask) == pattern_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (search_step && hit) offset[half] <= search_offset;
  end

  // expected rising edge, centred on the clean phase with the lower centre
  assign half_lower = clean[1] && (offset[1] < offset[0]);
  assign use_zero = clean[0] && !half_lower;
  assign beat_sum = SUM_W'(base) + SUM_W'(use_zero ? offset[0] : offset[1]) + SUM_W'(rise);

  assign centre = SPAN_W'({beat_sum, FINE_W'(0)}) - (use_zero ? SPAN_W'(HALF) : '0);

  // fine sweep sample of the current code
  assign beat = {1'b0, target_beat} - {1'b0, base};

  always_ff @(posedge clk) begin
    sample_beat   <= beat[OFFSET_W-1:0];
    sample_inside <= beat < (RE_COARSE_W + 1)'(WINDOW);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dqs_valid <= 1'b0;
      dqs_bit   <= 1'b0;
    end else begin
      dqs_valid <= sweep_read;
      dqs_bit   <= sweep_read && sample_inside && window[sample_beat];
    end
  end

endmodule
