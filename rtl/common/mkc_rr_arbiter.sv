// Round-robin arbiter; the pointer moves past the winner when the grant is taken.
module mkc_rr_arbiter #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [N-1:0]     req_i,
  input  logic             take_i,   // the grant is used this cycle
  output logic             valid_o,
  output logic [N-1:0]     grant_o,
  output logic [IDX_W-1:0] index_o
);

  logic [N-1:0] mask_q;            // requests at or above the pointer
  logic [N-1:0] masked_req;
  logic         masked_valid;
  logic [N-1:0] masked_onehot;
  logic [N-1:0] plain_onehot;
  logic [IDX_W-1:0] masked_index;
  logic [IDX_W-1:0] plain_index;
  logic         plain_valid;

  assign masked_req = req_i & mask_q;

  mkc_find_first #(
    .N(N)
  ) u_masked (
    .req_i    (masked_req),
    .valid_o  (masked_valid),
    .onehot_o (masked_onehot),
    .index_o  (masked_index)
  );

  mkc_find_first #(
    .N(N)
  ) u_plain (
    .req_i    (req_i),
    .valid_o  (plain_valid),
    .onehot_o (plain_onehot),
    .index_o  (plain_index)
  );

  assign valid_o = plain_valid;
  assign grant_o = masked_valid ? masked_onehot : plain_onehot;
  assign index_o = masked_valid ? masked_index : plain_index;

  // POINTER
  // Everything strictly above the winner stays eligible first next time; the prefix
  // OR keeps this at log2(N) levels.
  logic [N-1:0] above_winner;

  always_comb begin
    above_winner = grant_o << 1;
    for (int unsigned shift = 1; shift < N; shift *= 2) begin
      above_winner = above_winner | (above_winner << shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (take_i & valid_o) begin
      mask_q <= above_winner;
    end
  end

endmodule
