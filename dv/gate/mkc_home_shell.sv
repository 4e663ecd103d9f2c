// Parameterized shell that stands in for mkc_home and wraps the synthesized netlist.
module mkc_home
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     io_link_rst_n,
  input  logic [SLICE_W-1:0]       slice_id,

  // I/O PORT RX
  input  logic                     io_rxreq_rd_valid,
  input  mkc_fab_req_t             io_rxreq_rd,
  output logic                     io_rxreq_rd_credit,
  input  logic                     io_rxreq_wr_valid,
  input  mkc_fab_req_t             io_rxreq_wr,
  output logic                     io_rxreq_wr_credit,
  input  logic                     io_rxrsp_valid,
  input  mkc_fab_ack_t             io_rxrsp,
  output logic                     io_rxrsp_credit,
  input  logic                     io_rxdat_valid,
  input  mkc_fab_wdat_t            io_rxdat,
  input  logic [DATA_WIDTH-1:0]    io_rxdat_data,
  input  logic [STRB_W-1:0]        io_rxdat_mask,
  input  logic [POISON_W-1:0]      io_rxdat_poison,
  output logic                     io_rxdat_credit,

  // I/O PORT TX
  output logic                     io_txreq_valid,
  output mkc_fab_rxreq_t           io_txreq,
  input  logic                     io_txreq_credit,
  output logic                     io_txrsp_valid,
  output mkc_fab_rxrsp_t           io_txrsp,
  input  logic                     io_txrsp_credit,
  output logic                     io_txdat_valid,
  output mkc_fab_rdat_t            io_txdat,
  output logic [DATA_WIDTH-1:0]    io_txdat_data,
  output logic [POISON_W-1:0]      io_txdat_poison,
  input  logic                     io_txdat_credit,

  // CPU PORTS RX
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid,
  input  mkc_chi_req_t             cpu_rxreq [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid,
  input  mkc_chi_rsp_t             cpu_rxrsp [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid,
  input  mkc_chi_wdat_t            cpu_rxdat [NUM_CPU_PORTS],
  input  logic [DATA_WIDTH-1:0]    cpu_rxdat_data [NUM_CPU_PORTS],
  input  logic [POISON_W-1:0]      cpu_rxdat_poison [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit,

  // CPU PORTS TX
  output logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid,
  output mkc_chi_rxreq_t           cpu_txreq [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid,
  output mkc_chi_rxrsp_t           cpu_txrsp [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid,
  output mkc_chi_rdat_t            cpu_txdat [NUM_CPU_PORTS],
  output logic [DATA_WIDTH-1:0]    cpu_txdat_data [NUM_CPU_PORTS],
  output logic [POISON_W-1:0]      cpu_txdat_poison [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit,

  // MEMORY AXI WRITE ADDRESS
  output logic                     mem_awvalid,
  input  logic                     mem_awready,
  output logic [MEM_ID_W-1:0]      mem_awid,
  output logic [MEM_ADDR_W-1:0]    mem_awaddr,
  output logic [MEM_LEN_W-1:0]     mem_awlen,
  output logic [2:0]               mem_awsize,
  output logic [1:0]               mem_awburst,

  // MEMORY AXI WRITE DATA
  output logic                     mem_wvalid,
  input  logic                     mem_wready,
  output logic [DATA_WIDTH-1:0]    mem_wdata,
  output logic [STRB_W-1:0]        mem_wstrb,
  output logic                     mem_wlast,
  output logic [POISON_W-1:0]      mem_wuser,

  // MEMORY AXI WRITE RESPONSE
  input  logic                     mem_bvalid,
  output logic                     mem_bready,
  input  logic [MEM_ID_W-1:0]      mem_bid,
  input  logic [1:0]               mem_bresp,

  // MEMORY AXI READ ADDRESS
  output logic                     mem_arvalid,
  input  logic                     mem_arready,
  output logic [MEM_ID_W-1:0]      mem_arid,
  output logic [MEM_ADDR_W-1:0]    mem_araddr,
  output logic [MEM_LEN_W-1:0]     mem_arlen,
  output logic [2:0]               mem_arsize,
  output logic [1:0]               mem_arburst,

  // MEMORY AXI READ DATA
  input  logic                     mem_rvalid,
  output logic                     mem_rready,
  input  logic [MEM_ID_W-1:0]      mem_rid,
  input  logic [DATA_WIDTH-1:0]    mem_rdata,
  input  logic [1:0]               mem_rresp,
  input  logic                     mem_rlast,
  input  logic [POISON_W-1:0]      mem_ruser,

  // APB4
  input  logic                     apb_psel,
  input  logic                     apb_penable,
  input  logic                     apb_pwrite,
  input  logic [APB_ADDR_W-1:0]    apb_paddr,
  input  logic [31:0]              apb_pwdata,
  input  logic [3:0]               apb_pstrb,
  input  logic [2:0]               apb_pprot,
  output logic                     apb_pready,
  output logic [31:0]              apb_prdata,
  output logic                     apb_pslverr,

  output logic                     irq,
  output logic                     irq_fatal
);

  // UNPACKED PORTS
  // The netlist carries each array port as one vector with element 0 in its top bits, the
  // order in which Yosys packs an unpacked array.
  localparam int unsigned REQ_W = $bits(mkc_chi_req_t);
  localparam int unsigned RSP_W = $bits(mkc_chi_rsp_t);
  localparam int unsigned WDAT_W = $bits(mkc_chi_wdat_t);
  localparam int unsigned RXREQ_W = $bits(mkc_chi_rxreq_t);
  localparam int unsigned RXRSP_W = $bits(mkc_chi_rxrsp_t);
  localparam int unsigned RDAT_W = $bits(mkc_chi_rdat_t);

  logic [NUM_CPU_PORTS*REQ_W-1:0]      cpu_rxreq_flat;
  logic [NUM_CPU_PORTS*RSP_W-1:0]      cpu_rxrsp_flat;
  logic [NUM_CPU_PORTS*WDAT_W-1:0]     cpu_rxdat_flat;
  logic [NUM_CPU_PORTS*DATA_WIDTH-1:0] cpu_rxdat_data_flat;
  logic [NUM_CPU_PORTS*POISON_W-1:0]   cpu_rxdat_poison_flat;
  logic [NUM_CPU_PORTS*RXREQ_W-1:0]    cpu_txreq_flat;
  logic [NUM_CPU_PORTS*RXRSP_W-1:0]    cpu_txrsp_flat;
  logic [NUM_CPU_PORTS*RDAT_W-1:0]     cpu_txdat_flat;
  logic [NUM_CPU_PORTS*DATA_WIDTH-1:0] cpu_txdat_data_flat;
  logic [NUM_CPU_PORTS*POISON_W-1:0]   cpu_txdat_poison_flat;

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_port
    localparam int unsigned SLOT = NUM_CPU_PORTS - 1 - p;

    assign cpu_rxreq_flat[SLOT*REQ_W+:REQ_W]                = cpu_rxreq[p];
    assign cpu_rxrsp_flat[SLOT*RSP_W+:RSP_W]                = cpu_rxrsp[p];
    assign cpu_rxdat_flat[SLOT*WDAT_W+:WDAT_W]              = cpu_rxdat[p];
    assign cpu_rxdat_data_flat[SLOT*DATA_WIDTH+:DATA_WIDTH] = cpu_rxdat_data[p];
    assign cpu_rxdat_poison_flat[SLOT*POISON_W+:POISON_W]   = cpu_rxdat_poison[p];
    assign cpu_txreq[p]        = cpu_txreq_flat[SLOT*RXREQ_W+:RXREQ_W];
    assign cpu_txrsp[p]        = cpu_txrsp_flat[SLOT*RXRSP_W+:RXRSP_W];
    assign cpu_txdat[p]        = cpu_txdat_flat[SLOT*RDAT_W+:RDAT_W];
    assign cpu_txdat_data[p]   = cpu_txdat_data_flat[SLOT*DATA_WIDTH+:DATA_WIDTH];
    assign cpu_txdat_poison[p] = cpu_txdat_poison_flat[SLOT*POISON_W+:POISON_W];
  end

  // NETLIST
  // The build renames the netlist's top to mkc_home_netlist. Its port widths are fixed by the
  // configuration it was synthesized for, and the calling script checks them.
  mkc_home_netlist u_netlist (
    .clk                (clk),
    .rst_n              (rst_n),
    .io_link_rst_n      (io_link_rst_n),
    .slice_id           (slice_id),
    .io_rxreq_rd_valid  (io_rxreq_rd_valid),
    .io_rxreq_rd        (io_rxreq_rd),
    .io_rxreq_rd_credit (io_rxreq_rd_credit),
    .io_rxreq_wr_valid  (io_rxreq_wr_valid),
    .io_rxreq_wr        (io_rxreq_wr),
    .io_rxreq_wr_credit (io_rxreq_wr_credit),
    .io_rxrsp_valid     (io_rxrsp_valid),
    .io_rxrsp           (io_rxrsp),
    .io_rxrsp_credit    (io_rxrsp_credit),
    .io_rxdat_valid     (io_rxdat_valid),
    .io_rxdat           (io_rxdat),
    .io_rxdat_data      (io_rxdat_data),
    .io_rxdat_mask      (io_rxdat_mask),
    .io_rxdat_poison    (io_rxdat_poison),
    .io_rxdat_credit    (io_rxdat_credit),
    .io_txreq_valid     (io_txreq_valid),
    .io_txreq           (io_txreq),
    .io_txreq_credit    (io_txreq_credit),
    .io_txrsp_valid     (io_txrsp_valid),
    .io_txrsp           (io_txrsp),
    .io_txrsp_credit    (io_txrsp_credit),
    .io_txdat_valid     (io_txdat_valid),
    .io_txdat           (io_txdat),
    .io_txdat_data      (io_txdat_data),
    .io_txdat_poison    (io_txdat_poison),
    .io_txdat_credit    (io_txdat_credit),
    .cpu_rxreq_valid    (cpu_rxreq_valid),
    .cpu_rxreq          (cpu_rxreq_flat),
    .cpu_rxreq_credit   (cpu_rxreq_credit),
    .cpu_rxrsp_valid    (cpu_rxrsp_valid),
    .cpu_rxrsp          (cpu_rxrsp_flat),
    .cpu_rxrsp_credit   (cpu_rxrsp_credit),
    .cpu_rxdat_valid    (cpu_rxdat_valid),
    .cpu_rxdat          (cpu_rxdat_flat),
    .cpu_rxdat_data     (cpu_rxdat_data_flat),
    .cpu_rxdat_poison   (cpu_rxdat_poison_flat),
    .cpu_rxdat_credit   (cpu_rxdat_credit),
    .cpu_txreq_valid    (cpu_txreq_valid),
    .cpu_txreq          (cpu_txreq_flat),
    .cpu_txreq_credit   (cpu_txreq_credit),
    .cpu_txrsp_valid    (cpu_txrsp_valid),
    .cpu_txrsp          (cpu_txrsp_flat),
    .cpu_txrsp_credit   (cpu_txrsp_credit),
    .cpu_txdat_valid    (cpu_txdat_valid),
    .cpu_txdat          (cpu_txdat_flat),
    .cpu_txdat_data     (cpu_txdat_data_flat),
    .cpu_txdat_poison   (cpu_txdat_poison_flat),
    .cpu_txdat_credit   (cpu_txdat_credit),
    .mem_awvalid        (mem_awvalid),
    .mem_awready        (mem_awready),
    .mem_awid           (mem_awid),
    .mem_awaddr         (mem_awaddr),
    .mem_awlen          (mem_awlen),
    .mem_awsize         (mem_awsize),
    .mem_awburst        (mem_awburst),
    .mem_wvalid         (mem_wvalid),
    .mem_wready         (mem_wready),
    .mem_wdata          (mem_wdata),
    .mem_wstrb          (mem_wstrb),
    .mem_wlast          (mem_wlast),
    .mem_wuser          (mem_wuser),
    .mem_bvalid         (mem_bvalid),
    .mem_bready         (mem_bready),
    .mem_bid            (mem_bid),
    .mem_bresp          (mem_bresp),
    .mem_arvalid        (mem_arvalid),
    .mem_arready        (mem_arready),
    .mem_arid           (mem_arid),
    .mem_araddr         (mem_araddr),
    .mem_arlen          (mem_arlen),
    .mem_arsize         (mem_arsize),
    .mem_arburst        (mem_arburst),
    .mem_rvalid         (mem_rvalid),
    .mem_rready         (mem_rready),
    .mem_rid            (mem_rid),
    .mem_rdata          (mem_rdata),
    .mem_rresp          (mem_rresp),
    .mem_rlast          (mem_rlast),
    .mem_ruser          (mem_ruser),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_pready         (apb_pready),
    .apb_prdata         (apb_prdata),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
    .irq_fatal          (irq_fatal)
  );

endmodule
