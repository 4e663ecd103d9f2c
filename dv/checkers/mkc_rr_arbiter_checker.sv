// Checker for the round-robin arbiter.
module mkc_rr_arbiter_checker #(
  parameter int unsigned N = 8
) (
  input logic         clk,
  input logic         rst_n,
  input logic [N-1:0] req_i,
  input logic         valid_o,
  input logic [N-1:0] grant_o
);

  property p_grant_onehot;
    @(posedge clk) disable iff (!rst_n) valid_o |-> $onehot(
        grant_o
    );
  endproperty
  assert property (p_grant_onehot)
  else $error("arbiter grant not one-hot");

  property p_grant_requested;
    @(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0;
  endproperty
  assert property (p_grant_requested)
  else $error("arbiter granted an idle input");

  property p_valid_matches;
    @(posedge clk) disable iff (!rst_n) valid_o == (req_i != '0);
  endproperty
  assert property (p_valid_matches)
  else $error("arbiter valid does not match requests");

endmodule

bind mkc_rr_arbiter mkc_rr_arbiter_checker #(
  .N(N)
) u_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .req_i   (req_i),
  .valid_o (valid_o),
  .grant_o (grant_o)
);
