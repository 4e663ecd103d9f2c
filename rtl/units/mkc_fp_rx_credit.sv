// Credit return of one receive channel.
module mkc_fp_rx_credit
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic link_up_q,   // low in reset and in the cycle before cycle 1
  input  logic consume,     // a message was taken this cycle
  output logic fab_credit
);

  localparam int unsigned OWED_W = $clog2(RX_CREDITS + 2);

  logic [OWED_W-1:0] owed_q;

  // Reset leaves the whole initial handout owed. The wire is high in every cycle
  // with a credit owed, which returns a consumed message's credit two cycles after
  // the message was at the port.
  assign fab_credit = link_up_q & (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OWED_W'(RX_CREDITS);
    end else if (fab_credit || consume) begin
      owed_q <= owed_q - OWED_W'(fab_credit) + OWED_W'(consume);
    end
  end

endmodule
