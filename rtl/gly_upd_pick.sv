module gly_upd_pick #(
    parameter int SLOTS   = 40,
    parameter int CLASS_W = 3
) (
    input  logic [SLOTS-1:0]              allow,
    input  logic [SLOTS-1:0][CLASS_W-1:0] error_class,
    input  logic [SLOTS-1:0]              first,
    output logic [SLOTS-1:0]              pick,
    output logic [SLOTS-1:0]              after,
    output logic                          found
);

  localparam int CLASSES = (1 << CLASS_W) - 1;
  localparam int STAGES = $clog2(SLOTS);

  logic [CLASSES:1][SLOTS-1:0] at_least;
  logic [CLASSES:1] occupied;
  logic [CLASSES:0] above;
  logic [SLOTS-1:0] candidates;
  logic [SLOTS-1:0] upper;
  logic [STAGES:0][SLOTS-1:0] prefix;
  logic [STAGES:0][SLOTS-1:0] upper_prefix;
  logic wrap;
  logic [SLOTS-1:0] reach;

  // allowed slots at or above each class
  always_comb begin
    for (int k = 1; k <= CLASSES; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        at_least[k][s] = allow[s] && (error_class[s] >= CLASS_W'(k));
      end
      occupied[k] = |at_least[k];
    end
  end

  // keep only the top occupied class
  always_comb begin
    above[CLASSES] = 1'b0;
    for (int k = CLASSES - 1; k >= 0; k--) begin
      above[k] = above[k+1] || occupied[k+1];
    end
    for (int s = 0; s < SLOTS; s++) begin
      candidates[s] = at_least[1][s] && !above[error_class[s]];
    end
  end

  // round robin, the slots from the pointer up go first
  assign upper = candidates & first;

  // lowest index, log-depth prefix or on both halves
  assign prefix[0] = candidates;
  assign upper_prefix[0] = upper;

  for (genvar j = 0; j < STAGES; j++) begin : g_prefix
    assign prefix[j+1] = prefix[j] | (prefix[j] << (1 << j));
    assign upper_prefix[j+1] = upper_prefix[j] | (upper_prefix[j] << (1 << j));
  end

  assign wrap  = !upper_prefix[STAGES][SLOTS-1];
  assign reach = wrap ? prefix[STAGES] : upper_prefix[STAGES];

  assign pick  = (wrap ? candidates : upper) & ~(reach << 1);
  assign after = reach << 1;
  assign found = occupied[1];

endmodule
