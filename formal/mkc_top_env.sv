// Formal environment of the top level: a legal AXI master, APB master and fabric home.
module mkc_top_env
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 256,
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2,
  parameter int unsigned NUM_SLICES      = 2,
  parameter int unsigned MAX_LEN         = 3,    // longest AxLEN the master sends
  parameter int unsigned AW_DEPTH        = 4,    // accepted AWs still owed W beats
  parameter bit          APB_IDLE        = 1'b1,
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

  localparam int unsigned SIZE_MAX = $clog2(STRB_W);
  localparam int unsigned AW_PTR_W = (AW_DEPTH > 1) ? $clog2(AW_DEPTH) : 1;
  localparam int unsigned AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam int unsigned RX_CNT_W = $clog2(RX_CREDITS + 1);

  // DUT
  mkc_iocu #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES)
  ) u_dut (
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

  // RESET
  // Reset is applied in the first cycle only.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // HANDSHAKES
  logic aw_take;
  logic w_take;
  logic ar_take;

  assign aw_take = axi_awvalid & axi_awready;
  assign w_take  = axi_wvalid & axi_wready;
  assign ar_take = axi_arvalid & axi_arready;

  // Last cycle's requests, to hold a pending one stable.
  logic                  aw_pending_q;
  logic [ID_W-1:0]       awid_q;
  logic [ADDR_W-1:0]     awaddr_q;
  logic [LEN_W-1:0]      awlen_q;
  logic [2:0]            awsize_q;
  logic [1:0]            awburst_q;
  logic [AXUSER_W-1:0]   awuser_q;
  logic                  w_pending_q;
  logic [DATA_WIDTH-1:0] wdata_q;
  logic [STRB_W-1:0]     wstrb_q;
  logic                  wlast_q;
  logic [POISON_W-1:0]   wuser_q;
  logic                  ar_pending_q;
  logic [ID_W-1:0]       arid_q;
  logic [ADDR_W-1:0]     araddr_q;
  logic [LEN_W-1:0]      arlen_q;
  logic [2:0]            arsize_q;
  logic [1:0]            arburst_q;
  logic [AXUSER_W-1:0]   aruser_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
      ar_pending_q <= 1'b0;
    end else begin
      aw_pending_q <= axi_awvalid & ~axi_awready;
      w_pending_q  <= axi_wvalid & ~axi_wready;
      ar_pending_q <= axi_arvalid & ~axi_arready;
    end
  end

  always_ff @(posedge clk) begin
    awid_q    <= axi_awid;
    awaddr_q  <= axi_awaddr;
    awlen_q   <= axi_awlen;
    awsize_q  <= axi_awsize;
    awburst_q <= axi_awburst;
    awuser_q  <= axi_awuser;
    wdata_q   <= axi_wdata;
    wstrb_q   <= axi_wstrb;
    wlast_q   <= axi_wlast;
    wuser_q   <= axi_wuser;
    arid_q    <= axi_arid;
    araddr_q  <= axi_araddr;
    arlen_q   <= axi_arlen;
    arsize_q  <= axi_arsize;
    arburst_q <= axi_arburst;
    aruser_q  <= axi_aruser;
  end

  // W BEATS OWED
  // The master sends W beats only for accepted AWs, in AW order. This is narrower than
  // AXI4, which lets W lead AW, and keeps the beat count of every burst known here.
  logic [LEN_W-1:0]    aw_len_q [AW_DEPTH];
  logic [AW_PTR_W-1:0] aw_head_q;
  logic [AW_PTR_W-1:0] aw_tail_q;
  logic [AW_CNT_W-1:0] aw_count_q;
  logic [LEN_W-1:0]    w_beat_q;
  logic                w_burst_done;

  assign w_burst_done = w_take & axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q  <= '0;
      aw_tail_q  <= '0;
      aw_count_q <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_take) begin
        aw_tail_q <= (32'(aw_tail_q) == AW_DEPTH - 1) ? '0 : aw_tail_q + 1'b1;
      end
      if (w_burst_done) begin
        aw_head_q <= (32'(aw_head_q) == AW_DEPTH - 1) ? '0 : aw_head_q + 1'b1;
      end
      aw_count_q <= aw_count_q + AW_CNT_W'(aw_take) - AW_CNT_W'(w_burst_done);
      if (w_take) begin
        w_beat_q <= axi_wlast ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_len_q[aw_tail_q] <= axi_awlen;
    end
  end

  // AXI MASTER
  always_comb begin
    if (!rst_n) begin
      assume (!axi_awvalid);
      assume (!axi_wvalid);
      assume (!axi_arvalid);
    end

    // write address
    if (aw_pending_q) begin
      assume (axi_awvalid);
      assume (axi_awid == awid_q);
      assume (axi_awaddr == awaddr_q);
      assume (axi_awlen == awlen_q);
      assume (axi_awsize == awsize_q);
      assume (axi_awburst == awburst_q);
      assume (axi_awuser == awuser_q);
    end else if (axi_awvalid) begin
      assume (32'(aw_count_q) < AW_DEPTH);
    end
    if (axi_awvalid) begin
      assume (32'(axi_awlen) <= MAX_LEN);
      assume (32'(axi_awsize) <= SIZE_MAX);
      assume (axi_awburst != 2'd3);
      if (axi_awburst == AXI_BURST_WRAP) begin
        assume ((axi_awlen == 8'd1) || (axi_awlen == 8'd3) || (axi_awlen == 8'd7)
                || (axi_awlen == 8'd15));
        assume ((axi_awaddr & ((ADDR_W'(1) << axi_awsize) - 1'b1)) == '0);
      end
      if (axi_awburst == AXI_BURST_FIXED) begin
        assume (axi_awlen <= 8'd15);
      end
    end

    // write data
    if (w_pending_q) begin
      assume (axi_wvalid);
      assume (axi_wdata == wdata_q);
      assume (axi_wstrb == wstrb_q);
      assume (axi_wlast == wlast_q);
      assume (axi_wuser == wuser_q);
    end
    if (axi_wvalid) begin
      assume (aw_count_q != '0);
      assume (axi_wlast == (w_beat_q == aw_len_q[aw_head_q]));
    end

    // read address
    if (ar_pending_q) begin
      assume (axi_arvalid);
      assume (axi_arid == arid_q);
      assume (axi_araddr == araddr_q);
      assume (axi_arlen == arlen_q);
      assume (axi_arsize == arsize_q);
      assume (axi_arburst == arburst_q);
      assume (axi_aruser == aruser_q);
    end
    if (axi_arvalid) begin
      assume (32'(axi_arlen) <= MAX_LEN);
      assume (32'(axi_arsize) <= SIZE_MAX);
      assume (axi_arburst != 2'd3);
      if (axi_arburst == AXI_BURST_WRAP) begin
        assume ((axi_arlen == 8'd1) || (axi_arlen == 8'd3) || (axi_arlen == 8'd7)
                || (axi_arlen == 8'd15));
        assume ((axi_araddr & ((ADDR_W'(1) << axi_arsize) - 1'b1)) == '0);
      end
      if (axi_arburst == AXI_BURST_FIXED) begin
        assume (axi_arlen <= 8'd15);
      end
    end
  end

  // APB MASTER
  logic                  apb_setup_q;
  logic                  apb_wait_q;
  logic                  apb_pwrite_q;
  logic [APB_ADDR_W-1:0] apb_paddr_q;
  logic [31:0]           apb_pwdata_q;
  logic [3:0]            apb_pstrb_q;
  logic [2:0]            apb_pprot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_q <= 1'b0;
      apb_wait_q  <= 1'b0;
    end else begin
      apb_setup_q <= apb_psel & ~apb_penable;
      apb_wait_q  <= apb_psel & apb_penable & ~apb_pready;
    end
  end

  always_ff @(posedge clk) begin
    apb_pwrite_q <= apb_pwrite;
    apb_paddr_q  <= apb_paddr;
    apb_pwdata_q <= apb_pwdata;
    apb_pstrb_q  <= apb_pstrb;
    apb_pprot_q  <= apb_pprot;
  end

  always_comb begin
    if (APB_IDLE || !rst_n) begin
      assume (!apb_psel);
    end
    if (!apb_psel) begin
      assume (!apb_penable);
    end
    assume (apb_penable == (apb_setup_q | apb_wait_q));
    if (apb_setup_q || apb_wait_q) begin
      assume (apb_psel);
      assume (apb_pwrite == apb_pwrite_q);
      assume (apb_paddr == apb_paddr_q);
      assume (apb_pwdata == apb_pwdata_q);
      assume (apb_pstrb == apb_pstrb_q);
      assume (apb_pprot == apb_pprot_q);
    end
  end

  // TX CREDITS
  // Credits the bridge holds per counter. The home keeps at most 255 outstanding.
  logic [CREDIT_W-1:0] tx_held_q [4];
  logic [3:0]          tx_credit;
  logic [3:0]          tx_take;

  assign tx_credit = {fab_txdat_credit, fab_txrsp_credit, fab_txreq_wr_credit, fab_txreq_rd_credit};
  assign tx_take   = {fab_txdat_valid,
                      fab_txrsp_valid,
                      fab_txreq_wr_valid & ~fab_txreq_wr.reserved,
                      fab_txreq_rd_valid & ~fab_txreq_rd.reserved};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < 4; c++) begin
        tx_held_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        tx_held_q[c] <= tx_held_q[c] + CREDIT_W'(tx_credit[c]) - CREDIT_W'(tx_take[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      if (!rst_n || (tx_held_q[c] == '1)) begin
        assume (!tx_credit[c]);
      end
    end
  end

  // RX CREDITS
  // Credits the home holds per channel. It sends nothing without one.
  logic [RX_CNT_W-1:0] rx_held_q [3];
  logic [2:0]          rx_credit;
  logic [2:0]          rx_valid;

  assign rx_credit = {fab_rxdat_credit, fab_rxrsp_credit, fab_rxreq_credit};
  assign rx_valid  = {fab_rxdat_valid, fab_rxrsp_valid, fab_rxreq_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < 3; c++) begin
        rx_held_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < 3; c++) begin
        rx_held_q[c] <= rx_held_q[c] + RX_CNT_W'(rx_credit[c]) - RX_CNT_W'(rx_valid[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      if (!rst_n || (rx_held_q[c] == '0)) begin
        assume (!rx_valid[c]);
      end
    end
  end

endmodule
