// Checker for the flop FIFO.
module mkc_fifo_checker #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  parameter int unsigned LEVEL_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic               out_valid,
  input logic               out_ready,
  input logic [WIDTH-1:0]   out_data,
  input logic [LEVEL_W-1:0] level
);

  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH);
  endproperty
  assert property (p_level_bound)
  else $error("FIFO level above depth");

  property p_level_step;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> level == $past(
        level
    ) + LEVEL_W'($past(
        in_valid && in_ready
    )) - LEVEL_W'($past(
        out_valid && out_ready
    ));
  endproperty
  assert property (p_level_step)
  else $error("FIFO level lost a push or pop");

  property p_head_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty
  assert property (p_head_stable)
  else $error("FIFO head changed while stalled");

  property p_ready_when_empty;
    @(posedge clk) disable iff (!rst_n) !out_valid |-> in_ready;
  endproperty
  assert property (p_ready_when_empty)
  else $error("empty FIFO refuses a push");

endmodule

bind mkc_fifo mkc_fifo_checker #(
  .WIDTH   (WIDTH),
  .DEPTH   (DEPTH),
  .LEVEL_W (LEVEL_W)
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_valid  (in_valid),
  .in_ready  (in_ready),
  .out_valid (out_valid),
  .out_ready (out_ready),
  .out_data  (out_data),
  .level     (level)
);
