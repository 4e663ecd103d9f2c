// Mackerel home node top level: one slice of the directory with its snoop filter.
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

  localparam int unsigned IN_CHANNELS = 3 * NUM_CPU_PORTS + 4;  // request lanes, responses, data

  // INGRESS SIGNALS
  mkc_hn_request_t          in_pl_request_q;
  mkc_hn_ack_t              in_tk_ack;
  logic                     in_tk_link_abort;
  logic                     in_all_link_down;
  mkc_hn_snoop_response_t   in_sn_response [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] in_sn_dropped;
  mkc_hn_tracker_t          in_sn_dropped_id [NUM_CPU_PORTS];
  mkc_hn_dbuf_write_t       in_dt_write;
  logic [DATA_WIDTH-1:0]    in_dt_write_data;
  logic [STRB_W-1:0]        in_dt_write_mask;
  logic [POISON_W-1:0]      in_dt_write_poison;
  mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS];
  logic [NUM_PORTS-1:0]     in_eg_credit_grant_q;
  mkc_hn_err_event_t        in_rg_err [IN_ERR_PORTS];
  logic [IN_CHANNELS-1:0]   in_rg_unexpected_q;
  logic [NUM_PORTS-1:0]     in_rg_poisoned_q;

  // PIPELINE SIGNALS
  logic                     pl_in_ready_q;
  logic                     pl_in_init_done_q;
  mkc_hn_alloc_t            pl_tk_alloc;
  mkc_hn_load_t             pl_tk_load;
  logic                     pl_tk_sf_write_ready_q;
  mkc_line_addr_t           pl_all_line_q [NUM_TRACKERS];
  mkc_hn_snoop_request_t    pl_sn_snoop;
  mkc_hn_err_event_t        pl_rg_err [PL_ERR_PORTS];

  // TRACKER SIGNALS
  mkc_hn_sf_write_t         tk_pl_sf_write_q;
  logic [NUM_TRACKERS-1:0]  tk_all_free;
  logic                     tk_in_link_clean;
  logic [NUM_TRACKERS-1:0]  tk_in_answered_q;
  logic [NUM_TRACKERS-1:0]  tk_in_data_expected_q;
  logic [NUM_TRACKERS-1:0]  tk_in_ack_expected_q;
  mkc_hn_mem_command_t      tk_mem_command_q;
  mkc_hn_tx_want_t          tk_all_want_q [NUM_TRACKERS];
  mkc_hn_err_event_t        tk_rg_err [TK_ERR_PORTS];

  // SNOOP UNIT SIGNALS
  logic                     sn_pl_ready_q;
  mkc_hn_snoop_expect_t     sn_in_expect_q [NUM_TRACKERS];
  mkc_hn_presence_t         sn_in_drop_q [NUM_TRACKERS];
  mkc_hn_snoop_done_t       sn_tk_done;
  mkc_hn_presence_t         sn_tk_pending_q [NUM_TRACKERS];
  mkc_hn_snoop_message_t    sn_eg_snoop_q [NUM_CPU_PORTS];
  mkc_hn_err_event_t        sn_rg_err [SN_ERR_PORTS];

  // DATA BUFFER SIGNALS
  logic                     dt_in_write_ready;
  mkc_hn_dbuf_written_t     dt_all_written;
  logic                     dt_eg_read_ready;
  mkc_hn_dbuf_response_t    dt_eg_response_q;
  logic [DATA_WIDTH-1:0]    dt_eg_data_q;
  logic [POISON_W-1:0]      dt_eg_poison_q;
  logic                     dt_mem_read_ready;
  mkc_hn_dbuf_response_t    dt_mem_response_q;
  logic [DATA_WIDTH-1:0]    dt_mem_data_q;
  logic [STRB_W-1:0]        dt_mem_mask_q;
  logic [POISON_W-1:0]      dt_mem_poison_q;
  mkc_hn_err_event_t        dt_rg_err [DT_ERR_PORTS];

  // MEMORY PORT SIGNALS
  logic                     mem_tk_ready;
  mkc_hn_mem_done_t         mem_tk_read_done;
  mkc_hn_mem_done_t         mem_tk_write_done;
  mkc_hn_mem_beat_t         mem_all_r_q;
  logic [DATA_WIDTH-1:0]    mem_all_r_data_q;
  logic [POISON_W-1:0]      mem_all_r_poison_q;
  mkc_hn_dbuf_read_t        mem_dt_read;
  mkc_hn_err_event_t        mem_rg_err [MEM_ERR_PORTS];

  // EGRESS SIGNALS
  logic [NUM_TRACKERS-1:0]  eg_tk_grant_sent;
  logic [NUM_TRACKERS-1:0]  eg_tk_completion_sent;
  logic [NUM_TRACKERS-1:0]  eg_tk_data_sent;
  logic [NUM_CPU_PORTS-1:0] eg_sn_snoop_taken;
  logic [NUM_PORTS-1:0]     eg_in_retry_taken;
  logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken;
  mkc_hn_dbuf_read_t        eg_dt_read;

  // REGISTER SIGNALS
  logic [TIMEOUT_W-1:0]     rg_tk_snoop_timeout;
  logic [TIMEOUT_W-1:0]     rg_tk_mem_timeout;
  logic [TIMEOUT_W-1:0]     rg_tk_req_timeout;

  // INGRESS
  mkc_hn_ingress #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .IO_WRITE_TAGS     (IO_WRITE_TAGS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_ingress (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .io_link_rst_n            (io_link_rst_n),
    .slice_id                 (slice_id),
    .io_rxreq_rd_valid        (io_rxreq_rd_valid),
    .io_rxreq_rd              (io_rxreq_rd),
    .io_rxreq_rd_credit       (io_rxreq_rd_credit),
    .io_rxreq_wr_valid        (io_rxreq_wr_valid),
    .io_rxreq_wr              (io_rxreq_wr),
    .io_rxreq_wr_credit       (io_rxreq_wr_credit),
    .io_rxrsp_valid           (io_rxrsp_valid),
    .io_rxrsp                 (io_rxrsp),
    .io_rxrsp_credit          (io_rxrsp_credit),
    .io_rxdat_valid           (io_rxdat_valid),
    .io_rxdat                 (io_rxdat),
    .io_rxdat_data            (io_rxdat_data),
    .io_rxdat_mask            (io_rxdat_mask),
    .io_rxdat_poison          (io_rxdat_poison),
    .io_rxdat_credit          (io_rxdat_credit),
    .cpu_rxreq_valid          (cpu_rxreq_valid),
    .cpu_rxreq                (cpu_rxreq),
    .cpu_rxreq_credit         (cpu_rxreq_credit),
    .cpu_rxrsp_valid          (cpu_rxrsp_valid),
    .cpu_rxrsp                (cpu_rxrsp),
    .cpu_rxrsp_credit         (cpu_rxrsp_credit),
    .cpu_rxdat_valid          (cpu_rxdat_valid),
    .cpu_rxdat                (cpu_rxdat),
    .cpu_rxdat_data           (cpu_rxdat_data),
    .cpu_rxdat_poison         (cpu_rxdat_poison),
    .cpu_rxdat_credit         (cpu_rxdat_credit),
    .in_pl_request_q          (in_pl_request_q),
    .pl_in_ready_q            (pl_in_ready_q),
    .pl_in_init_done_q        (pl_in_init_done_q),
    .tk_all_free              (tk_all_free),
    .in_tk_ack                (in_tk_ack),
    .in_tk_link_abort         (in_tk_link_abort),
    .in_all_link_down         (in_all_link_down),
    .tk_in_link_clean         (tk_in_link_clean),
    .tk_in_answered_q         (tk_in_answered_q),
    .tk_in_data_expected_q    (tk_in_data_expected_q),
    .tk_in_ack_expected_q     (tk_in_ack_expected_q),
    .in_sn_response           (in_sn_response),
    .sn_in_expect_q           (sn_in_expect_q),
    .sn_in_drop_q             (sn_in_drop_q),
    .in_sn_dropped            (in_sn_dropped),
    .in_sn_dropped_id         (in_sn_dropped_id),
    .in_dt_write              (in_dt_write),
    .in_dt_write_data         (in_dt_write_data),
    .in_dt_write_mask         (in_dt_write_mask),
    .in_dt_write_poison       (in_dt_write_poison),
    .dt_in_write_ready        (dt_in_write_ready),
    .in_eg_retry_q            (in_eg_retry_q),
    .eg_in_retry_taken        (eg_in_retry_taken),
    .in_eg_credit_grant_q     (in_eg_credit_grant_q),
    .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
    .in_rg_err                (in_rg_err),
    .in_rg_unexpected_q       (in_rg_unexpected_q),
    .in_rg_poisoned_q         (in_rg_poisoned_q)
  );

  // REQUEST PIPELINE
  mkc_hn_pipeline #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS)
  ) u_pipeline (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .in_pl_request_q        (in_pl_request_q),
    .pl_in_ready_q          (pl_in_ready_q),
    .pl_in_init_done_q      (pl_in_init_done_q),
    .in_all_link_down       (in_all_link_down),
    .pl_tk_alloc            (pl_tk_alloc),
    .pl_tk_load             (pl_tk_load),
    .tk_pl_sf_write_q       (tk_pl_sf_write_q),
    .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
    .tk_all_free            (tk_all_free),
    .pl_all_line_q          (pl_all_line_q),
    .pl_sn_snoop            (pl_sn_snoop),
    .sn_pl_ready_q          (sn_pl_ready_q),
    .pl_rg_err              (pl_rg_err)
  );

  // TRACKERS
  mkc_hn_tracker #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_tracker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pl_tk_alloc            (pl_tk_alloc),
    .pl_tk_load             (pl_tk_load),
    .tk_pl_sf_write_q       (tk_pl_sf_write_q),
    .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
    .tk_all_free            (tk_all_free),
    .pl_all_line_q          (pl_all_line_q),
    .in_tk_ack              (in_tk_ack),
    .in_tk_link_abort       (in_tk_link_abort),
    .in_all_link_down       (in_all_link_down),
    .tk_in_link_clean       (tk_in_link_clean),
    .tk_in_answered_q       (tk_in_answered_q),
    .tk_in_data_expected_q  (tk_in_data_expected_q),
    .tk_in_ack_expected_q   (tk_in_ack_expected_q),
    .sn_tk_done             (sn_tk_done),
    .sn_tk_pending_q        (sn_tk_pending_q),
    .dt_all_written         (dt_all_written),
    .tk_mem_command_q       (tk_mem_command_q),
    .mem_tk_ready           (mem_tk_ready),
    .mem_tk_read_done       (mem_tk_read_done),
    .mem_tk_write_done      (mem_tk_write_done),
    .mem_all_r_q            (mem_all_r_q),
    .mem_all_r_poison_q     (mem_all_r_poison_q),
    .tk_all_want_q          (tk_all_want_q),
    .eg_tk_grant_sent       (eg_tk_grant_sent),
    .eg_tk_completion_sent  (eg_tk_completion_sent),
    .eg_tk_data_sent        (eg_tk_data_sent),
    .rg_tk_snoop_timeout    (rg_tk_snoop_timeout),
    .rg_tk_mem_timeout      (rg_tk_mem_timeout),
    .rg_tk_req_timeout      (rg_tk_req_timeout),
    .tk_rg_err              (tk_rg_err)
  );

  // SNOOP UNIT
  mkc_hn_snoop #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_snoop (
    .clk               (clk),
    .rst_n             (rst_n),
    .pl_sn_snoop       (pl_sn_snoop),
    .sn_pl_ready_q     (sn_pl_ready_q),
    .in_sn_response    (in_sn_response),
    .sn_in_expect_q    (sn_in_expect_q),
    .sn_in_drop_q      (sn_in_drop_q),
    .in_sn_dropped     (in_sn_dropped),
    .in_sn_dropped_id  (in_sn_dropped_id),
    .dt_all_written    (dt_all_written),
    .sn_tk_done        (sn_tk_done),
    .sn_tk_pending_q   (sn_tk_pending_q),
    .sn_eg_snoop_q     (sn_eg_snoop_q),
    .eg_sn_snoop_taken (eg_sn_snoop_taken),
    .sn_rg_err         (sn_rg_err)
  );

  // DATA BUFFER
  mkc_hn_data #(
    .DATA_WIDTH        (DATA_WIDTH),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_data (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_dt_write        (in_dt_write),
    .in_dt_write_data   (in_dt_write_data),
    .in_dt_write_mask   (in_dt_write_mask),
    .in_dt_write_poison (in_dt_write_poison),
    .dt_in_write_ready  (dt_in_write_ready),
    .mem_all_r_q        (mem_all_r_q),
    .mem_all_r_data_q   (mem_all_r_data_q),
    .mem_all_r_poison_q (mem_all_r_poison_q),
    .dt_all_written     (dt_all_written),
    .eg_dt_read         (eg_dt_read),
    .dt_eg_read_ready   (dt_eg_read_ready),
    .dt_eg_response_q   (dt_eg_response_q),
    .dt_eg_data_q       (dt_eg_data_q),
    .dt_eg_poison_q     (dt_eg_poison_q),
    .mem_dt_read        (mem_dt_read),
    .dt_mem_read_ready  (dt_mem_read_ready),
    .dt_mem_response_q  (dt_mem_response_q),
    .dt_mem_data_q      (dt_mem_data_q),
    .dt_mem_mask_q      (dt_mem_mask_q),
    .dt_mem_poison_q    (dt_mem_poison_q),
    .dt_rg_err          (dt_rg_err)
  );

  // MEMORY PORT
  mkc_hn_memory #(
    .DATA_WIDTH        (DATA_WIDTH),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_memory (
    .clk                (clk),
    .rst_n              (rst_n),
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
    .tk_mem_command_q   (tk_mem_command_q),
    .mem_tk_ready       (mem_tk_ready),
    .mem_tk_read_done   (mem_tk_read_done),
    .mem_tk_write_done  (mem_tk_write_done),
    .mem_all_r_q        (mem_all_r_q),
    .mem_all_r_data_q   (mem_all_r_data_q),
    .mem_all_r_poison_q (mem_all_r_poison_q),
    .mem_dt_read        (mem_dt_read),
    .dt_mem_read_ready  (dt_mem_read_ready),
    .dt_mem_response_q  (dt_mem_response_q),
    .dt_mem_data_q      (dt_mem_data_q),
    .dt_mem_mask_q      (dt_mem_mask_q),
    .dt_mem_poison_q    (dt_mem_poison_q),
    .mem_rg_err         (mem_rg_err)
  );

  // EGRESS
  mkc_hn_egress #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_egress (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .io_link_rst_n            (io_link_rst_n),
    .in_all_link_down         (in_all_link_down),
    .slice_id                 (slice_id),
    .io_txreq_valid           (io_txreq_valid),
    .io_txreq                 (io_txreq),
    .io_txreq_credit          (io_txreq_credit),
    .io_txrsp_valid           (io_txrsp_valid),
    .io_txrsp                 (io_txrsp),
    .io_txrsp_credit          (io_txrsp_credit),
    .io_txdat_valid           (io_txdat_valid),
    .io_txdat                 (io_txdat),
    .io_txdat_data            (io_txdat_data),
    .io_txdat_poison          (io_txdat_poison),
    .io_txdat_credit          (io_txdat_credit),
    .cpu_txreq_valid          (cpu_txreq_valid),
    .cpu_txreq                (cpu_txreq),
    .cpu_txreq_credit         (cpu_txreq_credit),
    .cpu_txrsp_valid          (cpu_txrsp_valid),
    .cpu_txrsp                (cpu_txrsp),
    .cpu_txrsp_credit         (cpu_txrsp_credit),
    .cpu_txdat_valid          (cpu_txdat_valid),
    .cpu_txdat                (cpu_txdat),
    .cpu_txdat_data           (cpu_txdat_data),
    .cpu_txdat_poison         (cpu_txdat_poison),
    .cpu_txdat_credit         (cpu_txdat_credit),
    .tk_all_want_q            (tk_all_want_q),
    .eg_tk_grant_sent         (eg_tk_grant_sent),
    .eg_tk_completion_sent    (eg_tk_completion_sent),
    .eg_tk_data_sent          (eg_tk_data_sent),
    .sn_eg_snoop_q            (sn_eg_snoop_q),
    .eg_sn_snoop_taken        (eg_sn_snoop_taken),
    .in_eg_retry_q            (in_eg_retry_q),
    .eg_in_retry_taken        (eg_in_retry_taken),
    .in_eg_credit_grant_q     (in_eg_credit_grant_q),
    .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
    .eg_dt_read               (eg_dt_read),
    .dt_eg_read_ready         (dt_eg_read_ready),
    .dt_eg_response_q         (dt_eg_response_q),
    .dt_eg_data_q             (dt_eg_data_q),
    .dt_eg_poison_q           (dt_eg_poison_q),
    .mem_all_r_q              (mem_all_r_q),
    .mem_all_r_data_q         (mem_all_r_data_q),
    .mem_all_r_poison_q       (mem_all_r_poison_q)
  );

  // REGISTERS AND ERRORS
  mkc_hn_regs #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .IO_WRITE_TAGS     (IO_WRITE_TAGS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS),
    .NUM_SLICES        (NUM_SLICES)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slice_id            (slice_id),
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
    .irq                 (irq),
    .irq_fatal           (irq_fatal),
    .rg_tk_snoop_timeout (rg_tk_snoop_timeout),
    .rg_tk_mem_timeout   (rg_tk_mem_timeout),
    .rg_tk_req_timeout   (rg_tk_req_timeout),
    .in_rg_err           (in_rg_err),
    .in_rg_unexpected_q  (in_rg_unexpected_q),
    .in_rg_poisoned_q    (in_rg_poisoned_q),
    .pl_rg_err           (pl_rg_err),
    .tk_rg_err           (tk_rg_err),
    .sn_rg_err           (sn_rg_err),
    .dt_rg_err           (dt_rg_err),
    .mem_rg_err          (mem_rg_err),
    .pl_all_line_q       (pl_all_line_q),
    .tk_all_want_q       (tk_all_want_q)
  );

endmodule
