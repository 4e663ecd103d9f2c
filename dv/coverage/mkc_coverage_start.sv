// Clears the coverage counts when the first reset takes hold.
module mkc_coverage_start (
  input logic clk,
  input logic rst_n
);

  // Before reset the state is random, so every case and if arm of a state
  // machine can fire without any stimulus. Counting restarts when reset falls,
  // or at the first clock edge in reset if it starts low. A reset arm that runs
  // in the same step before the clear is counted again at the next clock edge.
  initial begin
    @(negedge rst_n or posedge clk iff rst_n === 1'b0);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule
