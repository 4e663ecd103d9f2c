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
  // Doubling shifts keep the depth at log2(N) levels; a borrow chain would ripple at 128.
  logic [N-1:0] below;

  always_comb begin
    below = req_i;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      below = below | (below << shift);
    end
    below = below << 1;
  end

  assign valid_o  = |req_i;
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
