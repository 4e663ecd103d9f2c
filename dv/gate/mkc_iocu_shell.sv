// Parameterized shell that stands in for mkc_iocu and wraps the synthesized netlist.
module mkc_iocu
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI WRITE ADDRESS
  input  logic                  axi_awvalid,
  output logic                  axi_awready,
  input  logic [ID_W-1:0]       axi_awid,
  input  logic [ADDR_W-1:0]     axi_awaddr,
  input  logic [LEN_W-1:0]      axi_awlen,
  input  logic [2:0]            axi_awsize,
  input  logic [1:0]            axi_awburst,
  input  logic [AXUSER_W-1:0]   axi_awuser,

  // AXI WRITE DATA
  input  logic                  axi_wvalid,
  output logic                  axi_wready,
  input  logic [DATA_WIDTH-1:0] axi_wdata,
  input  logic [STRB_W-1:0]     axi_wstrb,
  input  logic                  axi_wlast,
  input  logic [POISON_W-1:0]   axi_wuser,

  // AXI WRITE RESPONSE
  output logic                  axi_bvalid,
  input  logic                  axi_bready,
  output logic [ID_W-1:0]       axi_bid,
  output logic [1:0]            axi_bresp,

  // AXI READ ADDRESS
  input  logic                  axi_arvalid,
  output logic                  axi_arready,
  input  logic [ID_W-1:0]       axi_arid,
  input  logic [ADDR_W-1:0]     axi_araddr,
  input  logic [LEN_W-1:0]      axi_arlen,
  input  logic [2:0]            axi_arsize,
  input  logic [1:0]            axi_arburst,
  input  logic [AXUSER_W-1:0]   axi_aruser,

  // AXI READ DATA
  output logic                  axi_rvalid,
  input  logic                  axi_rready,
  output logic [ID_W-1:0]       axi_rid,
  output logic [DATA_WIDTH-1:0] axi_rdata,
  output logic [1:0]            axi_rresp,
  output logic                  axi_rlast,
  output logic [POISON_W-1:0]   axi_ruser,

  // FABRIC TX
  output logic                  fab_txreq_rd_valid,
  output mkc_fab_req_t          fab_txreq_rd,
  input  logic                  fab_txreq_rd_credit,
  output logic                  fab_txreq_wr_valid,
  output mkc_fab_req_t          fab_txreq_wr,
  input  logic                  fab_txreq_wr_credit,
  output logic                  fab_txrsp_valid,
  output mkc_fab_ack_t          fab_txrsp,
  input  logic                  fab_txrsp_credit,
  output logic                  fab_txdat_valid,
  output mkc_fab_wdat_t         fab_txdat,
  output logic [DATA_WIDTH-1:0] fab_txdat_data,
  output logic [STRB_W-1:0]     fab_txdat_mask,
  output logic [POISON_W-1:0]   fab_txdat_poison,
  input  logic                  fab_txdat_credit,

  // FABRIC RX
  input  logic                  fab_rxreq_valid,
  input  mkc_fab_rxreq_t        fab_rxreq,
  output logic                  fab_rxreq_credit,
  input  logic                  fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t        fab_rxrsp,
  output logic                  fab_rxrsp_credit,
  input  logic                  fab_rxdat_valid,
  input  mkc_fab_rdat_t         fab_rxdat,
  input  logic [DATA_WIDTH-1:0] fab_rxdat_data,
  input  logic [POISON_W-1:0]   fab_rxdat_poison,
  output logic                  fab_rxdat_credit,

  // APB4
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic                  apb_pready,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pslverr,

  output logic                  irq
);

  // NETLIST
  // The build renames the netlist's top to mkc_iocu_netlist. Its port widths are fixed by the
  // configuration it was synthesized for, and the calling script checks its data width.
  mkc_iocu_netlist u_netlist (
    .clk                 (clk),
    .rst_n               (rst_n),
    .axi_awvalid         (axi_awvalid),
    .axi_awready         (axi_awready),
    .axi_awid            (axi_awid),
    .axi_awaddr          (axi_awaddr),
    .axi_awlen           (axi_awlen),
    .axi_awsize          (axi_awsize),
    .axi_awburst         (axi_awburst),
    .axi_awuser          (axi_awuser),
    .axi_wvalid          (axi_wvalid),
    .axi_wready          (axi_wready),
    .axi_wdata           (axi_wdata),
    .axi_wstrb           (axi_wstrb),
    .axi_wlast           (axi_wlast),
    .axi_wuser           (axi_wuser),
    .axi_bvalid          (axi_bvalid),
    .axi_bready          (axi_bready),
    .axi_bid             (axi_bid),
    .axi_bresp           (axi_bresp),
    .axi_arvalid         (axi_arvalid),
    .axi_arready         (axi_arready),
    .axi_arid            (axi_arid),
    .axi_araddr          (axi_araddr),
    .axi_arlen           (axi_arlen),
    .axi_arsize          (axi_arsize),
    .axi_arburst         (axi_arburst),
    .axi_aruser          (axi_aruser),
    .axi_rvalid          (axi_rvalid),
    .axi_rready          (axi_rready),
    .axi_rid             (axi_rid),
    .axi_rdata           (axi_rdata),
    .axi_rresp           (axi_rresp),
    .axi_rlast           (axi_rlast),
    .axi_ruser           (axi_ruser),
    .fab_txreq_rd_valid  (fab_txreq_rd_valid),
    .fab_txreq_rd        (fab_txreq_rd),
    .fab_txreq_rd_credit (fab_txreq_rd_credit),
    .fab_txreq_wr_valid  (fab_txreq_wr_valid),
    .fab_txreq_wr        (fab_txreq_wr),
    .fab_txreq_wr_credit (fab_txreq_wr_credit),
    .fab_txrsp_valid     (fab_txrsp_valid),
    .fab_txrsp           (fab_txrsp),
    .fab_txrsp_credit    (fab_txrsp_credit),
    .fab_txdat_valid     (fab_txdat_valid),
    .fab_txdat           (fab_txdat),
    .fab_txdat_data      (fab_txdat_data),
    .fab_txdat_mask      (fab_txdat_mask),
    .fab_txdat_poison    (fab_txdat_poison),
    .fab_txdat_credit    (fab_txdat_credit),
    .fab_rxreq_valid     (fab_rxreq_valid),
    .fab_rxreq           (fab_rxreq),
    .fab_rxreq_credit    (fab_rxreq_credit),
    .fab_rxrsp_valid     (fab_rxrsp_valid),
    .fab_rxrsp           (fab_rxrsp),
    .fab_rxrsp_credit    (fab_rxrsp_credit),
    .fab_rxdat_valid     (fab_rxdat_valid),
    .fab_rxdat           (fab_rxdat),
    .fab_rxdat_data      (fab_rxdat_data),
    .fab_rxdat_poison    (fab_rxdat_poison),
    .fab_rxdat_credit    (fab_rxdat_credit),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pprot           (apb_pprot),
    .apb_pready          (apb_pready),
    .apb_prdata          (apb_prdata),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq)
  );

  // RTL NAMES
  // The log overflow test forces this RTL register, which has no name in the netlist. The
  // stand-in keeps the testbench elaborating, and that test is not run against the netlist.
  if (1) begin : u_containment
    logic [COUNTER_W-1:0] overflow_q;
  end

endmodule
