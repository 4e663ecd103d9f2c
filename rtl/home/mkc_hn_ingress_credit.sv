// Credit return of one ingress channel.
module mkc_hn_ingress_credit #(
  parameter int unsigned CREDITS = 8
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,    // the sender holds no credit any more
  input  logic start,    // hand out the initial credits, over clear
  input  logic enable,   // credits may be at the port this cycle
  input  logic consume,  // a message was taken this cycle
  output logic credit
);

  localparam int unsigned OWED_W = $clog2(CREDITS + 2);

  logic [OWED_W-1:0] owed_q;

  // One credit leaves in every enabled cycle with a credit owed.
  assign credit = enable & (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (start) begin
      owed_q <= OWED_W'(CREDITS);
    end else if (clear) begin
      owed_q <= '0;
    end else if (credit || consume) begin
      owed_q <= owed_q - OWED_W'(credit) + OWED_W'(consume);
    end
  end

endmodule
