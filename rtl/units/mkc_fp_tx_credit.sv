// Credit counter of one transmit channel or request lane.
module mkc_fp_tx_credit
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned TAKE_W = 1
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                link_up_q,   // credits count from cycle 1 after reset
  input  logic                fab_credit,  // return wire from the home
  input  logic [TAKE_W-1:0]   take,        // credits spent this cycle
  output logic [CREDIT_W-1:0] count_q
);

  logic credit_q;

  // The return wire is registered before the adder so that the input path stays short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= fab_credit & link_up_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (credit_q || (take != '0)) begin
      count_q <= count_q + CREDIT_W'(credit_q) - CREDIT_W'(take);
    end
  end

endmodule
