// Formal harness for B and R responses of one watched AXI ID at the top-level ports.
module mkc_top_resp_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 256,
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2,
  parameter int unsigned NUM_SLICES      = 2,
  parameter int unsigned MAX_LEN         = 1,
  parameter int unsigned AW_DEPTH        = 4,
  parameter bit          B_CHECKS        = 1'b1,
  parameter bit          R_CHECKS        = 1'b1,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI
  input  logic                  axi_awvalid,
  input  logic [ID_W-1:0]       axi_awid,
  input  logic [ADDR_W-1:0]     axi_awaddr,
  input  logic [LEN_W-1:0]      axi_awlen,
  input  logic [2:0]            axi_awsize,
  input  logic [1:0]            axi_awburst,
  input  logic [AXUSER_W-1:0]   axi_awuser,
  input  logic                  axi_wvalid,
  input  logic [DATA_WIDTH-1:0] axi_wdata,
  input  logic [STRB_W-1:0]     axi_wstrb,
  input  logic                  axi_wlast,
  input  logic [POISON_W-1:0]   axi_wuser,
  input  logic                  axi_bready,
  input  logic                  axi_arvalid,
  input  logic [ID_W-1:0]       axi_arid,
  input  logic [ADDR_W-1:0]     axi_araddr,
  input  logic [LEN_W-1:0]      axi_arlen,
  input  logic [2:0]            axi_arsize,
  input  logic [1:0]            axi_arburst,
  input  logic [AXUSER_W-1:0]   axi_aruser,
  input  logic                  axi_rready,

  // FABRIC
  input  logic                  fab_txreq_rd_credit,
  input  logic                  fab_txreq_wr_credit,
  input  logic                  fab_txrsp_credit,
  input  logic                  fab_txdat_credit,
  input  logic                  fab_rxreq_valid,
  input  mkc_fab_rxreq_t        fab_rxreq,
  input  logic                  fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t        fab_rxrsp,
  input  logic                  fab_rxdat_valid,
  input  mkc_fab_rdat_t         fab_rxdat,
  input  logic [DATA_WIDTH-1:0] fab_rxdat_data,
  input  logic [POISON_W-1:0]   fab_rxdat_poison,

  // APB
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot
);

  localparam int unsigned R_DEPTH = 4;  // read bursts of the watched ID in flight
  localparam int unsigned R_PTR_W = $clog2(R_DEPTH);
  localparam int unsigned R_CNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned AW_PTR_W = (AW_DEPTH > 1) ? $clog2(AW_DEPTH) : 1;
  localparam int unsigned B_CNT_W = 4;

  // ENVIRONMENT AND DUT
  logic                  axi_awready;
  logic                  axi_wready;
  logic                  axi_bvalid;
  logic [ID_W-1:0]       axi_bid;
  logic [1:0]            axi_bresp;
  logic                  axi_arready;
  logic                  axi_rvalid;
  logic [ID_W-1:0]       axi_rid;
  logic [DATA_WIDTH-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [POISON_W-1:0]   axi_ruser;
  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic [DATA_WIDTH-1:0] fab_txdat_data;
  logic [STRB_W-1:0]     fab_txdat_mask;
  logic [POISON_W-1:0]   fab_txdat_poison;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_credit;
  logic                  apb_pready;
  logic [31:0]           apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  mkc_top_env #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES),
    .MAX_LEN         (MAX_LEN),
    .AW_DEPTH        (AW_DEPTH)
  ) u_env (
    .*
  );

  // WATCHED IDS
  // Free at reset and constant after it.
  logic [ID_W-1:0] watch_wid_q;
  logic [ID_W-1:0] watch_rid_q;

  always_ff @(posedge clk) begin
    watch_wid_q <= watch_wid_q;
    watch_rid_q <= watch_rid_q;
  end

  logic aw_take;
  logic w_done;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = axi_awvalid & axi_awready;
  assign w_done  = axi_wvalid & axi_wready & axi_wlast;
  assign b_take  = axi_bvalid & axi_bready & (axi_bid == watch_wid_q);
  assign ar_take = axi_arvalid & axi_arready & (axi_arid == watch_rid_q);
  assign r_take  = axi_rvalid & axi_rready & (axi_rid == watch_rid_q);

  // WRITE BURSTS
  // W bursts follow AW order, so the n-th WLAST closes the n-th accepted AW.
  logic [AW_DEPTH-1:0] aw_watched_q;
  logic [AW_PTR_W-1:0] aw_head_q;
  logic [AW_PTR_W-1:0] aw_tail_q;
  logic [B_CNT_W-1:0]  b_owed_q;      // watched bursts past WLAST without their B

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      b_owed_q  <= '0;
    end else begin
      if (aw_take) begin
        aw_tail_q <= (32'(aw_tail_q) == AW_DEPTH - 1) ? '0 : aw_tail_q + 1'b1;
      end
      if (w_done) begin
        aw_head_q <= (32'(aw_head_q) == AW_DEPTH - 1) ? '0 : aw_head_q + 1'b1;
      end
      b_owed_q <= b_owed_q + B_CNT_W'(w_done & aw_watched_q[aw_head_q]) - B_CNT_W'(b_take);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_watched_q[aw_tail_q] <= (axi_awid == watch_wid_q);
    end
  end

  // READ BURSTS
  logic [LEN_W-1:0]   r_len_q [R_DEPTH];
  logic [R_PTR_W-1:0] r_head_q;
  logic [R_PTR_W-1:0] r_tail_q;
  logic [R_CNT_W-1:0] r_count_q;
  logic [LEN_W-1:0]   r_beat_q;
  logic               r_done;

  assign r_done = r_take & axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_head_q  <= '0;
      r_tail_q  <= '0;
      r_count_q <= '0;
      r_beat_q  <= '0;
    end else begin
      if (ar_take) begin
        r_tail_q <= r_tail_q + 1'b1;
      end
      if (r_done) begin
        r_head_q <= r_head_q + 1'b1;
      end
      r_count_q <= r_count_q + R_CNT_W'(ar_take) - R_CNT_W'(r_done);
      if (r_take) begin
        r_beat_q <= axi_rlast ? '0 : r_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      r_len_q[r_tail_q] <= axi_arlen;
    end
  end

  // The master raises a new AR of the watched ID only while its list has room.
  always_comb begin
    if (axi_arvalid && (axi_arid == watch_rid_q) && !u_env.ar_pending_q) begin
      assume (32'(r_count_q) < R_DEPTH);
    end
  end

  // HELD RESPONSES
  logic            b_held_q;
  logic [ID_W-1:0] bid_q;
  logic [1:0]      bresp_q;
  logic            r_held_q;
  logic [ID_W-1:0] rid_q;
  logic            rlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_held_q <= 1'b0;
      r_held_q <= 1'b0;
    end else begin
      b_held_q <= axi_bvalid & ~axi_bready;
      r_held_q <= axi_rvalid & ~axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    bid_q   <= axi_bid;
    bresp_q <= axi_bresp;
    rid_q   <= axi_rid;
    rlast_q <= axi_rlast;
  end

  // PROPERTIES
  // A B of the watched ID needs a burst of that ID past its WLAST in an earlier cycle. An R
  // beat needs an AR accepted in an earlier cycle, and RLAST comes exactly on the last beat
  // of the oldest open burst of the ID. A response stays unchanged until it is taken.
  always_comb begin
    if (rst_n && B_CHECKS) begin
      if (axi_bvalid && (axi_bid == watch_wid_q)) begin
        assert (b_owed_q != '0);
      end
      if (b_held_q) begin
        assert (axi_bvalid);
        assert (axi_bid == bid_q);
        assert (axi_bresp == bresp_q);
      end
    end
    if (rst_n && R_CHECKS) begin
      if (axi_rvalid && (axi_rid == watch_rid_q)) begin
        assert (r_count_q != '0);
        assert (axi_rlast == (r_beat_q == r_len_q[r_head_q]));
      end
      if (r_held_q) begin
        assert (axi_rvalid);
        assert (axi_rid == rid_q);
        assert (axi_rlast == rlast_q);
      end
      if (ar_take) begin
        assert (32'(r_count_q) < R_DEPTH);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (b_take && (b_owed_q == B_CNT_W'(2)));
      cover (r_done && (r_len_q[r_head_q] != '0) && (r_count_q == R_CNT_W'(2)));
      cover (r_take && !axi_rlast && (axi_rresp == AXI_RESP_OKAY));
    end
  end

endmodule
