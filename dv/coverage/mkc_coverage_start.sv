// Clears the coverage counts once the first reset has taken hold.
module mkc_coverage_start (
  input logic clk,
  input logic rst_n
);

  // Before reset the state is random, so every case and if arm of a state
  // machine can fire once without any stimulus. Counting restarts on the
  // falling clock edge after the first rising edge in reset, once every flop
  // with a reset holds its reset value.
  initial begin
    @(posedge clk iff rst_n === 1'b0);
    @(negedge clk);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule
