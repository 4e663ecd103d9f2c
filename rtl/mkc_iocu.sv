// Mackerel-IOCU top level: AXI4 slave to sliced coherent fabric bridge.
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

  localparam int unsigned NWR = NUM_WR_TRACKERS;
  localparam int unsigned NRD = NUM_RD_TRACKERS;

  // FRONT END SIGNALS
  mkc_burst_alloc_t   fe_all_wburst_alloc;
  mkc_wr_alloc_t      fe_all_wr_alloc;
  mkc_wline_t         fe_wt_wline;
  mkc_burst_alloc_t   fe_all_rburst_alloc;
  mkc_rd_alloc_t      fe_all_rd_alloc;
  logic               fe_fp_wbuf_valid_q;
  logic [DATA_WIDTH-1:0] fe_fp_wbuf_data_q;
  logic [STRB_W-1:0]  fe_fp_wbuf_mask_q;
  logic [POISON_W-1:0] fe_fp_wbuf_poison_q;
  logic [POISON_W-1:0] fe_fp_wbuf_ded_q;
  mkc_err_event_t     fe_cu_err [FE_ERR_PORTS];
  logic [NUM_STREAMS-1:0] fe_cu_stream_busy;

  // ORDERING ENGINE SIGNALS
  mkc_burst_release_t oe_fe_rburst_release;
  mkc_ack_t           oe_all_ack_q;
  logic [NWR-1:0]     oe_wt_blocked;
  logic [NRD-1:0]     oe_rt_blocked;
  logic [NWR-1:0]     oe_wt_abort_vec;
  logic [NUM_STREAMS-1:0] oe_cu_stream_busy;
  mkc_line_addr_t     oe_all_wr_line_addr [NWR];
  mkc_line_addr_t     oe_all_rd_line_addr [NRD];
  mkc_stream_t        oe_all_wr_stream [NWR];
  mkc_stream_t        oe_all_rd_stream [NRD];

  // WRITE TRACKER SIGNALS
  logic               wt_fe_burst_free_valid;
  mkc_idx_t           wt_fe_burst_free_idx;
  logic               wt_fe_tag_free_valid;
  mkc_idx_t           wt_fe_tag_free_idx;
  logic [NWR-1:0]     wt_oe_cmp_ok_vec;
  logic [NWR-1:0]     wt_oe_abort_ack_vec;
  mkc_idx_event_t     wt_oe_drop_retire;
  logic [NWR-1:0]     wt_fp_req_vec;
  mkc_req_info_t      wt_fp_req_info [NWR];
  logic [NWR-1:0]     wt_fp_data_vec;
  mkc_idx_event_t     wt_cu_ready;
  mkc_fail_t          wt_cu_fail [FAIL_PORTS];
  mkc_err_event_t     wt_cu_err [WT_ERR_PORTS];
  logic [NWR-1:0]     wt_cu_wait_vec;
  logic [NUM_STREAMS-1:0] wt_cu_stream_busy;

  // READ TRACKER SIGNALS
  logic               rt_fe_burst_free_valid;
  mkc_idx_t           rt_fe_burst_free_idx;
  logic               rt_fe_tag_free_valid;
  mkc_idx_t           rt_fe_tag_free_idx;
  mkc_idx_event_t     rt_oe_release;
  logic [NRD-1:0]     rt_fp_req_vec;
  mkc_req_info_t      rt_fp_req_info [NRD];
  mkc_idx_event_t     rt_cu_ready;
  mkc_idx_event_t     rt_cu_row_check;
  mkc_err_event_t     rt_cu_err [RT_ERR_PORTS];
  logic [NRD-1:0]     rt_cu_wait_vec;
  logic [NUM_STREAMS-1:0] rt_cu_stream_busy;

  // FABRIC PORT SIGNALS
  mkc_tag_event_t     fp_all_wr_req_sent;
  mkc_tag_event_t     fp_all_rd_req_sent;
  logic               fp_fe_wbuf_rd_valid;
  mkc_idx_t           fp_fe_wbuf_rd_tag;
  logic               fp_fe_wbuf_rd_beat;
  mkc_data_sent_t     fp_wt_data_sent;
  logic               fp_oe_ack_credit_ok;
  mkc_rx_req_t        fp_all_rx_req;
  mkc_rx_rsp_t        fp_all_rx_rsp;
  mkc_rx_dat_t        fp_rt_rx_dat;
  logic [DATA_WIDTH-1:0] fp_rt_rx_data;
  logic [POISON_W-1:0] fp_rt_rx_poison;
  mkc_err_event_t     fp_cu_err [FP_ERR_PORTS];

  // CONTAINMENT SIGNALS
  mkc_stream_state_e  cu_all_stream_state [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] cu_oe_hold;
  mkc_abort_t         cu_all_abort;
  mkc_idx_event_t     cu_wt_timeout;
  mkc_idx_event_t     cu_rt_timeout;
  logic [NUM_STREAMS-1:0] cu_rg_idle;
  logic [ERR_COUNT_W-1:0] cu_rg_err_count [NUM_STREAMS];
  logic [15:0]        cu_rg_int_status;
  logic               cu_rg_log_valid;
  mkc_err_record_t    cu_rg_log_head;
  logic [7:0]         cu_rg_log_level;
  logic [COUNTER_W-1:0] cu_rg_log_overflow;
  logic [COUNTER_W-1:0] cu_rg_counter [NUM_ERR_TYPES];

  // REGISTER SIGNALS
  logic [NUM_STREAMS-1:0] rg_wt_b_late;
  logic [TIMEOUT_W-1:0] rg_cu_timeout [NUM_STREAMS];
  logic [15:0]        rg_cu_int_mask;
  mkc_reg_cmd_t       rg_cu_cmd;

  // AXI FRONT END
  mkc_axi_frontend #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_frontend (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_awvalid            (axi_awvalid),
    .axi_awready            (axi_awready),
    .axi_awid               (axi_awid),
    .axi_awaddr             (axi_awaddr),
    .axi_awlen              (axi_awlen),
    .axi_awsize             (axi_awsize),
    .axi_awburst            (axi_awburst),
    .axi_awuser             (axi_awuser),
    .axi_wvalid             (axi_wvalid),
    .axi_wready             (axi_wready),
    .axi_wdata              (axi_wdata),
    .axi_wstrb              (axi_wstrb),
    .axi_wlast              (axi_wlast),
    .axi_wuser              (axi_wuser),
    .axi_arvalid            (axi_arvalid),
    .axi_arready            (axi_arready),
    .axi_arid               (axi_arid),
    .axi_araddr             (axi_araddr),
    .axi_arlen              (axi_arlen),
    .axi_arsize             (axi_arsize),
    .axi_arburst            (axi_arburst),
    .axi_aruser             (axi_aruser),
    .cu_all_stream_state    (cu_all_stream_state),
    .rg_fe_b_late           (rg_wt_b_late),
    .cu_all_abort           (cu_all_abort),
    .wt_fe_burst_free_valid (wt_fe_burst_free_valid),
    .wt_fe_burst_free_idx   (wt_fe_burst_free_idx),
    .wt_fe_tag_free_valid   (wt_fe_tag_free_valid),
    .wt_fe_tag_free_idx     (wt_fe_tag_free_idx),
    .fe_all_wburst_alloc    (fe_all_wburst_alloc),
    .fe_all_wr_alloc        (fe_all_wr_alloc),
    .fe_wt_wline            (fe_wt_wline),
    .rt_fe_burst_free_valid (rt_fe_burst_free_valid),
    .rt_fe_burst_free_idx   (rt_fe_burst_free_idx),
    .rt_fe_tag_free_valid   (rt_fe_tag_free_valid),
    .rt_fe_tag_free_idx     (rt_fe_tag_free_idx),
    .fe_all_rburst_alloc    (fe_all_rburst_alloc),
    .oe_fe_rburst_release   (oe_fe_rburst_release),
    .fe_all_rd_alloc        (fe_all_rd_alloc),
    .fp_fe_wbuf_rd_valid    (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag      (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat     (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_valid_q     (fe_fp_wbuf_valid_q),
    .fe_fp_wbuf_data_q      (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q      (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q    (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q       (fe_fp_wbuf_ded_q),
    .fe_cu_err              (fe_cu_err),
    .fe_cu_stream_busy      (fe_cu_stream_busy)
  );

  // ORDERING ENGINE
  mkc_order_engine #(
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_order_engine (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fe_all_wburst_alloc  (fe_all_wburst_alloc),
    .fe_all_wr_alloc      (fe_all_wr_alloc),
    .fe_all_rburst_alloc  (fe_all_rburst_alloc),
    .fe_all_rd_alloc      (fe_all_rd_alloc),
    .oe_fe_rburst_release (oe_fe_rburst_release),
    .wt_oe_cmp_ok_vec     (wt_oe_cmp_ok_vec),
    .wt_oe_abort_ack_vec  (wt_oe_abort_ack_vec),
    .wt_oe_drop_retire    (wt_oe_drop_retire),
    .rt_oe_release        (rt_oe_release),
    .fp_oe_ack_credit_ok  (fp_oe_ack_credit_ok),
    .oe_all_ack_q         (oe_all_ack_q),
    .oe_wt_blocked        (oe_wt_blocked),
    .oe_rt_blocked        (oe_rt_blocked),
    .cu_oe_hold           (cu_oe_hold),
    .cu_all_abort         (cu_all_abort),
    .oe_wt_abort_vec      (oe_wt_abort_vec),
    .oe_cu_stream_busy    (oe_cu_stream_busy),
    .oe_all_wr_line_addr  (oe_all_wr_line_addr),
    .oe_all_rd_line_addr  (oe_all_rd_line_addr),
    .oe_all_wr_stream     (oe_all_wr_stream),
    .oe_all_rd_stream     (oe_all_rd_stream)
  );

  // WRITE TRACKER
  mkc_wr_tracker #(
    .NUM_WR_TRACKERS (NWR),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_wr_tracker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_bvalid             (axi_bvalid),
    .axi_bready             (axi_bready),
    .axi_bid                (axi_bid),
    .axi_bresp              (axi_bresp),
    .wt_fe_burst_free_valid (wt_fe_burst_free_valid),
    .wt_fe_burst_free_idx   (wt_fe_burst_free_idx),
    .wt_fe_tag_free_valid   (wt_fe_tag_free_valid),
    .wt_fe_tag_free_idx     (wt_fe_tag_free_idx),
    .fe_all_wburst_alloc    (fe_all_wburst_alloc),
    .fe_all_wr_alloc        (fe_all_wr_alloc),
    .fe_wt_wline            (fe_wt_wline),
    .oe_wt_blocked          (oe_wt_blocked),
    .oe_wt_abort_vec        (oe_wt_abort_vec),
    .oe_all_ack_q           (oe_all_ack_q),
    .wt_oe_cmp_ok_vec       (wt_oe_cmp_ok_vec),
    .wt_oe_abort_ack_vec    (wt_oe_abort_ack_vec),
    .wt_oe_drop_retire      (wt_oe_drop_retire),
    .wt_fp_req_vec          (wt_fp_req_vec),
    .wt_fp_req_info         (wt_fp_req_info),
    .wt_fp_data_vec         (wt_fp_data_vec),
    .fp_all_wr_req_sent     (fp_all_wr_req_sent),
    .fp_wt_data_sent        (fp_wt_data_sent),
    .fp_all_rx_req          (fp_all_rx_req),
    .fp_all_rx_rsp          (fp_all_rx_rsp),
    .cu_wt_timeout          (cu_wt_timeout),
    .cu_all_abort           (cu_all_abort),
    .wt_cu_ready            (wt_cu_ready),
    .wt_cu_fail             (wt_cu_fail),
    .wt_cu_err              (wt_cu_err),
    .wt_cu_wait_vec         (wt_cu_wait_vec),
    .wt_cu_stream_busy      (wt_cu_stream_busy)
  );

  // READ TRACKER AND RETURN REORDER
  mkc_rd_tracker #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_rd_tracker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_rvalid             (axi_rvalid),
    .axi_rready             (axi_rready),
    .axi_rid                (axi_rid),
    .axi_rdata              (axi_rdata),
    .axi_rresp              (axi_rresp),
    .axi_rlast              (axi_rlast),
    .axi_ruser              (axi_ruser),
    .rt_fe_burst_free_valid (rt_fe_burst_free_valid),
    .rt_fe_burst_free_idx   (rt_fe_burst_free_idx),
    .rt_fe_tag_free_valid   (rt_fe_tag_free_valid),
    .rt_fe_tag_free_idx     (rt_fe_tag_free_idx),
    .fe_all_rburst_alloc    (fe_all_rburst_alloc),
    .fe_all_rd_alloc        (fe_all_rd_alloc),
    .oe_rt_blocked          (oe_rt_blocked),
    .rt_oe_release          (rt_oe_release),
    .rt_fp_req_vec          (rt_fp_req_vec),
    .rt_fp_req_info         (rt_fp_req_info),
    .fp_all_rd_req_sent     (fp_all_rd_req_sent),
    .fp_all_rx_rsp          (fp_all_rx_rsp),
    .fp_rt_rx_dat           (fp_rt_rx_dat),
    .fp_rt_rx_data          (fp_rt_rx_data),
    .fp_rt_rx_poison        (fp_rt_rx_poison),
    .cu_rt_timeout          (cu_rt_timeout),
    .rt_cu_ready            (rt_cu_ready),
    .rt_cu_row_check        (rt_cu_row_check),
    .rt_cu_err              (rt_cu_err),
    .rt_cu_wait_vec         (rt_cu_wait_vec),
    .rt_cu_stream_busy      (rt_cu_stream_busy)
  );

  // FABRIC PORT
  mkc_fabric_port #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_SLICES      (NUM_SLICES)
  ) u_fabric_port (
    .clk                 (clk),
    .rst_n               (rst_n),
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
    .wt_fp_req_vec       (wt_fp_req_vec),
    .wt_fp_req_info      (wt_fp_req_info),
    .rt_fp_req_vec       (rt_fp_req_vec),
    .rt_fp_req_info      (rt_fp_req_info),
    .oe_all_wr_line_addr (oe_all_wr_line_addr),
    .oe_all_rd_line_addr (oe_all_rd_line_addr),
    .fp_all_wr_req_sent  (fp_all_wr_req_sent),
    .fp_all_rd_req_sent  (fp_all_rd_req_sent),
    .wt_fp_data_vec      (wt_fp_data_vec),
    .fp_fe_wbuf_rd_valid (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag   (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat  (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_valid_q  (fe_fp_wbuf_valid_q),
    .fe_fp_wbuf_data_q   (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q   (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q    (fe_fp_wbuf_ded_q),
    .fp_wt_data_sent     (fp_wt_data_sent),
    .oe_all_ack_q        (oe_all_ack_q),
    .fp_oe_ack_credit_ok (fp_oe_ack_credit_ok),
    .fp_all_rx_req       (fp_all_rx_req),
    .fp_all_rx_rsp       (fp_all_rx_rsp),
    .fp_rt_rx_dat        (fp_rt_rx_dat),
    .fp_rt_rx_data       (fp_rt_rx_data),
    .fp_rt_rx_poison     (fp_rt_rx_poison),
    .fp_cu_err           (fp_cu_err)
  );

  // CONTAINMENT
  mkc_containment #(
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_containment (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wt_cu_fail          (wt_cu_fail),
    .fe_cu_err           (fe_cu_err),
    .wt_cu_err           (wt_cu_err),
    .rt_cu_err           (rt_cu_err),
    .fp_cu_err           (fp_cu_err),
    .cu_all_stream_state (cu_all_stream_state),
    .cu_oe_hold          (cu_oe_hold),
    .cu_all_abort        (cu_all_abort),
    .fe_cu_stream_busy   (fe_cu_stream_busy),
    .wt_cu_stream_busy   (wt_cu_stream_busy),
    .rt_cu_stream_busy   (rt_cu_stream_busy),
    .oe_cu_stream_busy   (oe_cu_stream_busy),
    .wt_cu_ready         (wt_cu_ready),
    .rt_cu_ready         (rt_cu_ready),
    .rt_cu_row_check     (rt_cu_row_check),
    .fp_all_wr_req_sent  (fp_all_wr_req_sent),
    .fp_all_rd_req_sent  (fp_all_rd_req_sent),
    .wt_cu_wait_vec      (wt_cu_wait_vec),
    .rt_cu_wait_vec      (rt_cu_wait_vec),
    .oe_all_wr_stream    (oe_all_wr_stream),
    .oe_all_rd_stream    (oe_all_rd_stream),
    .oe_all_wr_line_addr (oe_all_wr_line_addr),
    .oe_all_rd_line_addr (oe_all_rd_line_addr),
    .cu_wt_timeout       (cu_wt_timeout),
    .cu_rt_timeout       (cu_rt_timeout),
    .rg_cu_timeout       (rg_cu_timeout),
    .rg_cu_int_mask      (rg_cu_int_mask),
    .rg_cu_cmd           (rg_cu_cmd),
    .cu_rg_idle          (cu_rg_idle),
    .cu_rg_err_count     (cu_rg_err_count),
    .cu_rg_int_status    (cu_rg_int_status),
    .cu_rg_log_valid     (cu_rg_log_valid),
    .cu_rg_log_head      (cu_rg_log_head),
    .cu_rg_log_level     (cu_rg_log_level),
    .cu_rg_log_overflow  (cu_rg_log_overflow),
    .cu_rg_counter       (cu_rg_counter),
    .irq                 (irq)
  );

  // REGISTERS
  mkc_regs #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n),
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
    .rg_wt_b_late        (rg_wt_b_late),
    .rg_cu_timeout       (rg_cu_timeout),
    .rg_cu_int_mask      (rg_cu_int_mask),
    .rg_cu_cmd           (rg_cu_cmd),
    .cu_all_stream_state (cu_all_stream_state),
    .cu_rg_idle          (cu_rg_idle),
    .cu_rg_err_count     (cu_rg_err_count),
    .cu_rg_int_status    (cu_rg_int_status),
    .cu_rg_log_valid     (cu_rg_log_valid),
    .cu_rg_log_head      (cu_rg_log_head),
    .cu_rg_log_level     (cu_rg_log_level),
    .cu_rg_log_overflow  (cu_rg_log_overflow),
    .cu_rg_counter       (cu_rg_counter)
  );

endmodule
