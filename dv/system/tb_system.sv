// System testbench: the bridge, one home per slice, memories, CPU caches and an observer.
`timescale 1ns / 1ps

module tb_system
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_tb_pkg::*;
  import mkc_sys_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_WR_TRACKERS   = 64,
  parameter int unsigned NUM_RD_TRACKERS   = 96,
  parameter int unsigned NUM_STREAMS       = 32,
  parameter int unsigned NUM_SLICES        = 8,
  parameter int unsigned NUM_CPU_PORTS     = 2,
  parameter int unsigned HOME_TRACKERS     = 32,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 2,
  parameter int unsigned SF_SETS           = 256,
  parameter int unsigned SF_WAYS           = 4
);
  localparam int unsigned STRB_W = DATA_WIDTH / 8;
  localparam int unsigned POISON_W = DATA_WIDTH / 64;
  localparam int unsigned MEM_ID_W = HN_ID_W;
  localparam int unsigned HOME_APB_W = 12;

  // CLOCK AND RESET
  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // BRIDGE PORTS
  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [ID_W-1:0]       axi_awid;
  logic [ADDR_W-1:0]     axi_awaddr;
  logic [LEN_W-1:0]      axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic [AXUSER_W-1:0]   axi_awuser;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [DATA_WIDTH-1:0] axi_wdata;
  logic [STRB_W-1:0]     axi_wstrb;
  logic                  axi_wlast;
  logic [POISON_W-1:0]   axi_wuser;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [ID_W-1:0]       axi_bid;
  logic [1:0]            axi_bresp;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [ID_W-1:0]       axi_arid;
  logic [ADDR_W-1:0]     axi_araddr;
  logic [LEN_W-1:0]      axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [AXUSER_W-1:0]   axi_aruser;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [ID_W-1:0]       axi_rid;
  logic [DATA_WIDTH-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [POISON_W-1:0]   axi_ruser;

  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_rd_credit;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txreq_wr_credit;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txrsp_credit;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic [DATA_WIDTH-1:0] fab_txdat_data;
  logic [STRB_W-1:0]     fab_txdat_mask;
  logic [POISON_W-1:0]   fab_txdat_poison;
  logic                  fab_txdat_credit;
  logic                  fab_rxreq_valid;
  mkc_fab_rxreq_t        fab_rxreq;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_valid;
  mkc_fab_rxrsp_t        fab_rxrsp;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_valid;
  mkc_fab_rdat_t         fab_rxdat;
  logic [DATA_WIDTH-1:0] fab_rxdat_data;
  logic [POISON_W-1:0]   fab_rxdat_poison;
  logic                  fab_rxdat_credit;

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0]           apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic                  apb_pready;
  logic [31:0]           apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  // HOME PORTS, ONE ELEMENT PER SLICE
  logic                     io_rxreq_rd_valid  [NUM_SLICES];
  mkc_fab_req_t             io_rxreq_rd        [NUM_SLICES];
  logic                     io_rxreq_rd_credit [NUM_SLICES];
  logic                     io_rxreq_wr_valid  [NUM_SLICES];
  mkc_fab_req_t             io_rxreq_wr        [NUM_SLICES];
  logic                     io_rxreq_wr_credit [NUM_SLICES];
  logic                     io_rxrsp_valid     [NUM_SLICES];
  mkc_fab_ack_t             io_rxrsp           [NUM_SLICES];
  logic                     io_rxrsp_credit    [NUM_SLICES];
  logic                     io_rxdat_valid     [NUM_SLICES];
  mkc_fab_wdat_t            io_rxdat           [NUM_SLICES];
  logic [DATA_WIDTH-1:0]    io_rxdat_data      [NUM_SLICES];
  logic [STRB_W-1:0]        io_rxdat_mask      [NUM_SLICES];
  logic [POISON_W-1:0]      io_rxdat_poison    [NUM_SLICES];
  logic                     io_rxdat_credit    [NUM_SLICES];
  logic                     io_txreq_valid     [NUM_SLICES];
  mkc_fab_rxreq_t           io_txreq           [NUM_SLICES];
  logic                     io_txreq_credit    [NUM_SLICES];
  logic                     io_txrsp_valid     [NUM_SLICES];
  mkc_fab_rxrsp_t           io_txrsp           [NUM_SLICES];
  logic                     io_txrsp_credit    [NUM_SLICES];
  logic                     io_txdat_valid     [NUM_SLICES];
  mkc_fab_rdat_t            io_txdat           [NUM_SLICES];
  logic [DATA_WIDTH-1:0]    io_txdat_data      [NUM_SLICES];
  logic [POISON_W-1:0]      io_txdat_poison    [NUM_SLICES];
  logic                     io_txdat_credit    [NUM_SLICES];

  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid    [NUM_SLICES];
  mkc_chi_req_t             cpu_rxreq          [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit   [NUM_SLICES];
  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid    [NUM_SLICES];
  mkc_chi_rsp_t             cpu_rxrsp          [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit   [NUM_SLICES];
  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid    [NUM_SLICES];
  mkc_chi_wdat_t            cpu_rxdat          [NUM_SLICES][NUM_CPU_PORTS];
  logic [DATA_WIDTH-1:0]    cpu_rxdat_data     [NUM_SLICES][NUM_CPU_PORTS];
  logic [POISON_W-1:0]      cpu_rxdat_poison   [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit   [NUM_SLICES];
  logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid    [NUM_SLICES];
  mkc_chi_rxreq_t           cpu_txreq          [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit   [NUM_SLICES];
  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid    [NUM_SLICES];
  mkc_chi_rxrsp_t           cpu_txrsp          [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit   [NUM_SLICES];
  logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid    [NUM_SLICES];
  mkc_chi_rdat_t            cpu_txdat          [NUM_SLICES][NUM_CPU_PORTS];
  logic [DATA_WIDTH-1:0]    cpu_txdat_data     [NUM_SLICES][NUM_CPU_PORTS];
  logic [POISON_W-1:0]      cpu_txdat_poison   [NUM_SLICES][NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit   [NUM_SLICES];

  logic                     mem_awvalid  [NUM_SLICES];
  logic                     mem_awready  [NUM_SLICES];
  logic [MEM_ID_W-1:0]      mem_awid     [NUM_SLICES];
  logic [ADDR_W-1:0]        mem_awaddr   [NUM_SLICES];
  logic [7:0]               mem_awlen    [NUM_SLICES];
  logic [2:0]               mem_awsize   [NUM_SLICES];
  logic [1:0]               mem_awburst  [NUM_SLICES];
  logic                     mem_wvalid   [NUM_SLICES];
  logic                     mem_wready   [NUM_SLICES];
  logic [DATA_WIDTH-1:0]    mem_wdata    [NUM_SLICES];
  logic [STRB_W-1:0]        mem_wstrb    [NUM_SLICES];
  logic                     mem_wlast    [NUM_SLICES];
  logic [POISON_W-1:0]      mem_wuser    [NUM_SLICES];
  logic                     mem_bvalid   [NUM_SLICES];
  logic                     mem_bready   [NUM_SLICES];
  logic [MEM_ID_W-1:0]      mem_bid      [NUM_SLICES];
  logic [1:0]               mem_bresp    [NUM_SLICES];
  logic                     mem_arvalid  [NUM_SLICES];
  logic                     mem_arready  [NUM_SLICES];
  logic [MEM_ID_W-1:0]      mem_arid     [NUM_SLICES];
  logic [ADDR_W-1:0]        mem_araddr   [NUM_SLICES];
  logic [7:0]               mem_arlen    [NUM_SLICES];
  logic [2:0]               mem_arsize   [NUM_SLICES];
  logic [1:0]               mem_arburst  [NUM_SLICES];
  logic                     mem_rvalid   [NUM_SLICES];
  logic                     mem_rready   [NUM_SLICES];
  logic [MEM_ID_W-1:0]      mem_rid      [NUM_SLICES];
  logic [DATA_WIDTH-1:0]    mem_rdata    [NUM_SLICES];
  logic [1:0]               mem_rresp    [NUM_SLICES];
  logic                     mem_rlast    [NUM_SLICES];
  logic [POISON_W-1:0]      mem_ruser    [NUM_SLICES];

  logic                     home_apb_pready  [NUM_SLICES];
  logic [31:0]              home_apb_prdata  [NUM_SLICES];
  logic                     home_apb_pslverr [NUM_SLICES];
  logic                     home_irq         [NUM_SLICES];
  logic                     home_irq_fatal   [NUM_SLICES];

  // BRIDGE
  mkc_iocu #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES)
  ) u_iocu (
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

  // HOMES
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_home
    mkc_home #(
      .DATA_WIDTH        (DATA_WIDTH),
      .NUM_CPU_PORTS     (NUM_CPU_PORTS),
      .HOME_TRACKERS     (HOME_TRACKERS),
      .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
      .IO_WRITE_TAGS     (NUM_WR_TRACKERS),
      .EVICT_TRACKERS    (EVICT_TRACKERS),
      .SF_SETS           (SF_SETS),
      .SF_WAYS           (SF_WAYS),
      .NUM_SLICES        (NUM_SLICES)
    ) u_home (
      .clk                (clk),
      .rst_n              (rst_n),
      .io_link_rst_n      (rst_n),
      .slice_id           (SLICE_W'(slice)),
      .io_rxreq_rd_valid  (io_rxreq_rd_valid[slice]),
      .io_rxreq_rd        (io_rxreq_rd[slice]),
      .io_rxreq_rd_credit (io_rxreq_rd_credit[slice]),
      .io_rxreq_wr_valid  (io_rxreq_wr_valid[slice]),
      .io_rxreq_wr        (io_rxreq_wr[slice]),
      .io_rxreq_wr_credit (io_rxreq_wr_credit[slice]),
      .io_rxrsp_valid     (io_rxrsp_valid[slice]),
      .io_rxrsp           (io_rxrsp[slice]),
      .io_rxrsp_credit    (io_rxrsp_credit[slice]),
      .io_rxdat_valid     (io_rxdat_valid[slice]),
      .io_rxdat           (io_rxdat[slice]),
      .io_rxdat_data      (io_rxdat_data[slice]),
      .io_rxdat_mask      (io_rxdat_mask[slice]),
      .io_rxdat_poison    (io_rxdat_poison[slice]),
      .io_rxdat_credit    (io_rxdat_credit[slice]),
      .io_txreq_valid     (io_txreq_valid[slice]),
      .io_txreq           (io_txreq[slice]),
      .io_txreq_credit    (io_txreq_credit[slice]),
      .io_txrsp_valid     (io_txrsp_valid[slice]),
      .io_txrsp           (io_txrsp[slice]),
      .io_txrsp_credit    (io_txrsp_credit[slice]),
      .io_txdat_valid     (io_txdat_valid[slice]),
      .io_txdat           (io_txdat[slice]),
      .io_txdat_data      (io_txdat_data[slice]),
      .io_txdat_poison    (io_txdat_poison[slice]),
      .io_txdat_credit    (io_txdat_credit[slice]),
      .cpu_rxreq_valid    (cpu_rxreq_valid[slice]),
      .cpu_rxreq          (cpu_rxreq[slice]),
      .cpu_rxreq_credit   (cpu_rxreq_credit[slice]),
      .cpu_rxrsp_valid    (cpu_rxrsp_valid[slice]),
      .cpu_rxrsp          (cpu_rxrsp[slice]),
      .cpu_rxrsp_credit   (cpu_rxrsp_credit[slice]),
      .cpu_rxdat_valid    (cpu_rxdat_valid[slice]),
      .cpu_rxdat          (cpu_rxdat[slice]),
      .cpu_rxdat_data     (cpu_rxdat_data[slice]),
      .cpu_rxdat_poison   (cpu_rxdat_poison[slice]),
      .cpu_rxdat_credit   (cpu_rxdat_credit[slice]),
      .cpu_txreq_valid    (cpu_txreq_valid[slice]),
      .cpu_txreq          (cpu_txreq[slice]),
      .cpu_txreq_credit   (cpu_txreq_credit[slice]),
      .cpu_txrsp_valid    (cpu_txrsp_valid[slice]),
      .cpu_txrsp          (cpu_txrsp[slice]),
      .cpu_txrsp_credit   (cpu_txrsp_credit[slice]),
      .cpu_txdat_valid    (cpu_txdat_valid[slice]),
      .cpu_txdat          (cpu_txdat[slice]),
      .cpu_txdat_data     (cpu_txdat_data[slice]),
      .cpu_txdat_poison   (cpu_txdat_poison[slice]),
      .cpu_txdat_credit   (cpu_txdat_credit[slice]),
      .mem_awvalid        (mem_awvalid[slice]),
      .mem_awready        (mem_awready[slice]),
      .mem_awid           (mem_awid[slice]),
      .mem_awaddr         (mem_awaddr[slice]),
      .mem_awlen          (mem_awlen[slice]),
      .mem_awsize         (mem_awsize[slice]),
      .mem_awburst        (mem_awburst[slice]),
      .mem_wvalid         (mem_wvalid[slice]),
      .mem_wready         (mem_wready[slice]),
      .mem_wdata          (mem_wdata[slice]),
      .mem_wstrb          (mem_wstrb[slice]),
      .mem_wlast          (mem_wlast[slice]),
      .mem_wuser          (mem_wuser[slice]),
      .mem_bvalid         (mem_bvalid[slice]),
      .mem_bready         (mem_bready[slice]),
      .mem_bid            (mem_bid[slice]),
      .mem_bresp          (mem_bresp[slice]),
      .mem_arvalid        (mem_arvalid[slice]),
      .mem_arready        (mem_arready[slice]),
      .mem_arid           (mem_arid[slice]),
      .mem_araddr         (mem_araddr[slice]),
      .mem_arlen          (mem_arlen[slice]),
      .mem_arsize         (mem_arsize[slice]),
      .mem_arburst        (mem_arburst[slice]),
      .mem_rvalid         (mem_rvalid[slice]),
      .mem_rready         (mem_rready[slice]),
      .mem_rid            (mem_rid[slice]),
      .mem_rdata          (mem_rdata[slice]),
      .mem_rresp          (mem_rresp[slice]),
      .mem_rlast          (mem_rlast[slice]),
      .mem_ruser          (mem_ruser[slice]),
      .apb_psel           (1'b0),
      .apb_penable        (1'b0),
      .apb_pwrite         (1'b0),
      .apb_paddr          ({HOME_APB_W{1'b0}}),
      .apb_pwdata         (32'd0),
      .apb_pstrb          (4'd0),
      .apb_pprot          (3'd0),
      .apb_pready         (home_apb_pready[slice]),
      .apb_prdata         (home_apb_prdata[slice]),
      .apb_pslverr        (home_apb_pslverr[slice]),
      .irq                (home_irq[slice]),
      .irq_fatal          (home_irq_fatal[slice])
    );
  end

  `include "tb_system_engine.svh"
  `include "tb_system_tests.svh"

endmodule
