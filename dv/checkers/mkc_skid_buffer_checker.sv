// Checker for the skid buffer handshakes.
module mkc_skid_buffer_checker #(
  parameter int unsigned WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_ready,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data
);

  property p_out_hold;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty
  assert property (p_out_hold)
  else $error("skid output dropped or changed while stalled");

  // A stall on the output reaches the input one cycle later, never sooner.
  property p_ready_after_free;
    @(posedge clk) disable iff (!rst_n) !out_valid && $past(
        rst_n
    ) |=> in_ready;
  endproperty
  assert property (p_ready_after_free)
  else $error("skid buffer not ready after draining");

  // No transfer is taken while the logic behind the buffer is in reset. Sampled on the
  // falling edge because flops without a reset edge hold random values until the first
  // rising edge in simulation.
  property p_not_ready_in_reset;
    @(negedge clk) !rst_n |-> !in_ready;
  endproperty
  assert property (p_not_ready_in_reset)
  else $error("skid buffer ready during reset");

endmodule

bind mkc_skid_buffer mkc_skid_buffer_checker #(
  .WIDTH(WIDTH)
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_ready  (in_ready),
  .out_valid (out_valid),
  .out_ready (out_ready),
  .out_data  (out_data)
);
