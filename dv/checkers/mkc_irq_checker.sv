// Interrupt latency from an error completion at the fabric port.
module mkc_irq_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
  input logic           fab_rxrsp_valid,
  input mkc_fab_rxrsp_t fab_rxrsp,
  input logic [15:0]    rg_cu_int_mask,
  input logic           irq
);

  localparam int unsigned IRQ_BUDGET = 16;

  // An error completion is a write failure, or a protocol error when no write expects it.
  localparam logic [15:0] COMPLETION_BITS = (16'(1) << ERR_WR_CMP_DATA)
                                          | (16'(1) << ERR_WR_CMP_NONDATA)
                                          | (16'(1) << ERR_PROTOCOL);

  logic error_completion;
  logic unmasked;

  assign error_completion = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_COMPLETION)
                            & (fab_rxrsp.status != FAB_OK);
  assign unmasked         = (rg_cu_int_mask & COMPLETION_BITS) == '0;

  property p_irq_from_port;
    @(posedge clk) disable iff (!rst_n)
      error_completion && unmasked |-> ##[1:IRQ_BUDGET] (irq || !unmasked);
  endproperty
  assert property (p_irq_from_port)
  else $error("irq not high within %0d cycles of an error completion at the port", IRQ_BUDGET);

endmodule

bind mkc_iocu mkc_irq_checker u_irq_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .fab_rxrsp_valid (fab_rxrsp_valid),
  .fab_rxrsp       (fab_rxrsp),
  .rg_cu_int_mask  (rg_cu_int_mask),
  .irq             (irq)
);
