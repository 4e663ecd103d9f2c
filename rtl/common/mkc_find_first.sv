// Lowest set bit of a request vector, as one-hot and as an index.
module mkc_find_first #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic [N-1:0]     req_i,
  output logic             valid_o,
  output logic [N-1:0]     onehot_o,
  output logic [IDX_W-1:0] index_o
);

  // PREFIX OR
  // The prefix runs over groups of four bits, and each bit adds the requests below it in
  // its own group. That takes half the gates of a prefix over every bit for one more level.
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;

  logic [GROUPS*GROUP-1:0] padded;
  logic [GROUPS-1:0]       group_any;
  logic [GROUPS-1:0]       group_below;   // a lower group has a request
  logic [N-1:0]            below;

  assign padded = (GROUPS * GROUP)'(req_i);

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = |padded[g*GROUP+:GROUP];
    end
    group_below = group_any;
    for (int unsigned shift = 1; shift < GROUPS; shift *= 2) begin
      group_below = group_below | (group_below << shift);
    end
    group_below = group_below << 1;
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      below[i] = group_below[i/GROUP];
      for (int unsigned j = (i / GROUP) * GROUP; j < i; j++) begin
        below[i] = below[i] | req_i[j];
      end
    end
  end

  assign valid_o  = |group_any;
  assign onehot_o = req_i & ~below;

  // INDEX
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot_o[i]) begin
        index_o |= IDX_W'(i);
      end
    end
  end

endmodule
