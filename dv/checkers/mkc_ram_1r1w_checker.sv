// Checker for the RAM wrapper: a row is never read and written in the same cycle.
module mkc_ram_1r1w_checker #(
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk,
  input logic              wr_en_i,
  input logic [ADDR_W-1:0] wr_addr_i,
  input logic              rd_en_i,
  input logic [ADDR_W-1:0] rd_addr_i
);

  // The macros leave read-during-write of one row undefined, so users must never do it.
  property p_no_collision;
    @(posedge clk) !(wr_en_i && rd_en_i && wr_addr_i == rd_addr_i);
  endproperty
  assert property (p_no_collision)
  else $error("RAM row read and written in one cycle");

endmodule

bind mkc_ram_1r1w mkc_ram_1r1w_checker #(
  .ADDR_W(ADDR_W)
) u_checker (
  .clk       (clk),
  .wr_en_i   (wr_en_i),
  .wr_addr_i (wr_addr_i),
  .rd_en_i   (rd_en_i),
  .rd_addr_i (rd_addr_i)
);
