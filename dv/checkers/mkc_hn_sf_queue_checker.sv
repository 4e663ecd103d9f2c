// Checker for a snoop filter bank's update queue: no write is ever lost.
module mkc_hn_sf_queue_checker #(
  parameter int unsigned DEPTH   = 4,
  parameter int unsigned LEVEL_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               update_valid,
  input logic               correct_valid,
  input logic               correct_taken,
  input logic               pop,
  input logic               head_valid,
  input logic [LEVEL_W-1:0] level_q
);

  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) 32'(level_q) <= DEPTH;
  endproperty
  assert property (p_level_bound)
  else $error("bank queue level above its depth");

  // The ready to the trackers is registered from the room left, so an update always fits.
  property p_update_fits;
    @(posedge clk) disable iff (!rst_n)
    update_valid |-> 32'(level_q) < DEPTH || (pop && head_valid);
  endproperty
  assert property (p_update_fits)
  else $error("update write pushed into a full bank queue");

  property p_correct_only_offered;
    @(posedge clk) disable iff (!rst_n) correct_taken |-> correct_valid;
  endproperty
  assert property (p_correct_only_offered)
  else $error("correction taken without one offered");

endmodule

bind mkc_hn_sf_queue mkc_hn_sf_queue_checker #(
  .DEPTH   (DEPTH),
  .LEVEL_W (LEVEL_W)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .update_valid  (update_valid),
  .correct_valid (correct_valid),
  .correct_taken (correct_taken),
  .pop           (pop),
  .head_valid    (head_valid),
  .level_q       (level_q)
);
