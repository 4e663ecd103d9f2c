// Checker for the one-port RAM wrapper: every access names a row of the array.
module mkc_ram_1rw_checker #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned ADDR_W = 8
) (
  input logic              clk,
  input logic              en_i,
  input logic [ADDR_W-1:0] addr_i
);

  property p_row_in_range;
    @(posedge clk) en_i |-> 32'(addr_i) < DEPTH;
  endproperty
  assert property (p_row_in_range)
  else $error("RAM access beyond the last row");

endmodule

bind mkc_ram_1rw mkc_ram_1rw_checker #(
  .DEPTH  (DEPTH),
  .ADDR_W (ADDR_W)
) u_checker (
  .clk    (clk),
  .en_i   (en_i),
  .addr_i (addr_i)
);
