// Read trackers, the read buffer, the read burst table and the R scheduler.
module mkc_rd_tracker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // AXI READ DATA
  output logic                       axi_rvalid,
  input  logic                       axi_rready,
  output logic [ID_W-1:0]            axi_rid,
  output logic [DATA_WIDTH-1:0]      axi_rdata,
  output logic [1:0]                 axi_rresp,
  output logic                       axi_rlast,
  output logic [POISON_W-1:0]        axi_ruser,

  // FRONT END
  output logic                       rt_fe_burst_free_valid,
  output mkc_idx_t                   rt_fe_burst_free_idx,
  output logic                       rt_fe_tag_free_valid,
  output mkc_idx_t                   rt_fe_tag_free_idx,
  input  mkc_burst_alloc_t           fe_all_rburst_alloc,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,

  // ORDERING ENGINE
  input  logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  output mkc_idx_event_t             rt_oe_release,

  // FABRIC PORT
  output logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  output mkc_req_info_t              rt_fp_req_info [NUM_RD_TRACKERS],
  input  mkc_tag_event_t             fp_all_rd_req_sent,
  input  mkc_rx_rsp_t                fp_all_rx_rsp,
  input  mkc_rx_dat_t                fp_rt_rx_dat,
  input  logic [DATA_WIDTH-1:0]      fp_rt_rx_data,
  input  logic [POISON_W-1:0]        fp_rt_rx_poison,

  // CONTAINMENT
  input  mkc_idx_event_t             cu_rt_timeout,
  output mkc_idx_event_t             rt_cu_ready,
  output mkc_idx_event_t             rt_cu_row_check,
  output mkc_err_event_t             rt_cu_err [RT_ERR_PORTS],
  output logic [NUM_RD_TRACKERS-1:0] rt_cu_wait_vec,
  output logic [NUM_STREAMS-1:0]     rt_cu_stream_busy
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;
  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;
  localparam int unsigned ROW_ADDR_W = $clog2(NRD * ROWS);
  localparam int unsigned BURST_BEATS_W = LEN_W + 1;

  // TAG TABLE SIGNALS
  logic                     tt_rb_write;
  logic [ROW_ADDR_W-1:0]    tt_rb_write_row;
  logic [NRD-1:0]           tt_bt_ready;
  mkc_idx_event_t           tt_bt_done;
  mkc_idx_event_t           tt_bt_timeout;
  logic [NRD-1:0]           tt_rp_timed_out;
  logic [ROWS-1:0]          tt_rp_row_error  [NRD];
  logic [POISON_W-1:0]      tt_rp_row_poison [NRD][ROWS];
  logic [NUM_STREAMS-1:0]   tt_stream_busy;

  // BURST TABLE SIGNALS
  logic [NRD-1:0]           bt_tt_relaxed;
  logic                     bt_rp_line_valid;
  logic                     bt_rp_line_has_tag;
  mkc_idx_t                 bt_rp_line_tag;
  logic [BURST_BEATS_W-1:0] bt_rp_line_beats;
  logic                     bt_rp_line_end;
  mkc_axi_id_t              bt_rp_line_id;
  mkc_stream_t              bt_rp_line_stream;
  mkc_idx_t                 bt_rp_line_burst;
  logic [NUM_STREAMS-1:0]   bt_stream_busy;

  // RETURN PATH SIGNALS
  logic                     rp_bt_line_ready;
  mkc_idx_event_t           rp_bt_burst_retire;
  mkc_idx_event_t           rp_tt_read_done;
  logic                     rp_rb_read;
  logic [ROW_ADDR_W-1:0]    rp_rb_read_row;

  // READ BUFFER SIGNALS
  logic [DATA_WIDTH-1:0]    rb_rp_data_s2;
  logic [POISON_W-1:0]      rb_rp_single_s2;
  logic [POISON_W-1:0]      rb_rp_double_s2;

  // LINE STATE MACHINES
  mkc_rt_tag_table #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_tag_table (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rt_fe_tag_free_valid (rt_fe_tag_free_valid),
    .rt_fe_tag_free_idx   (rt_fe_tag_free_idx),
    .fe_all_rd_alloc      (fe_all_rd_alloc),
    .bt_tt_relaxed        (bt_tt_relaxed),
    .oe_rt_blocked        (oe_rt_blocked),
    .rt_fp_req_vec        (rt_fp_req_vec),
    .rt_fp_req_info       (rt_fp_req_info),
    .fp_all_rd_req_sent   (fp_all_rd_req_sent),
    .fp_all_rx_rsp        (fp_all_rx_rsp),
    .fp_rt_rx_dat         (fp_rt_rx_dat),
    .fp_rt_rx_poison      (fp_rt_rx_poison),
    .tt_rb_write          (tt_rb_write),
    .tt_rb_write_row      (tt_rb_write_row),
    .rt_oe_release        (rt_oe_release),
    .tt_bt_ready          (tt_bt_ready),
    .tt_bt_done           (tt_bt_done),
    .tt_bt_timeout        (tt_bt_timeout),
    .tt_rp_timed_out      (tt_rp_timed_out),
    .tt_rp_row_error      (tt_rp_row_error),
    .tt_rp_row_poison     (tt_rp_row_poison),
    .rp_tt_read_done      (rp_tt_read_done),
    .cu_rt_timeout        (cu_rt_timeout),
    .tt_cu_data_err       (rt_cu_err[0]),
    .tt_cu_timeout_err    (rt_cu_err[2]),
    .rt_cu_wait_vec       (rt_cu_wait_vec),
    .tt_stream_busy       (tt_stream_busy)
  );

  // BURST TABLE AND LINE PICK
  mkc_rt_burst_table #(
    .NUM_RD_TRACKERS (NRD),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_burst_table (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rt_fe_burst_free_valid (rt_fe_burst_free_valid),
    .rt_fe_burst_free_idx   (rt_fe_burst_free_idx),
    .fe_all_rburst_alloc    (fe_all_rburst_alloc),
    .fe_all_rd_alloc        (fe_all_rd_alloc),
    .bt_tt_relaxed          (bt_tt_relaxed),
    .tt_bt_ready            (tt_bt_ready),
    .tt_bt_done             (tt_bt_done),
    .tt_bt_timeout          (tt_bt_timeout),
    .rp_bt_line_ready       (rp_bt_line_ready),
    .bt_rp_line_valid       (bt_rp_line_valid),
    .bt_rp_line_has_tag     (bt_rp_line_has_tag),
    .bt_rp_line_tag         (bt_rp_line_tag),
    .bt_rp_line_beats       (bt_rp_line_beats),
    .bt_rp_line_end         (bt_rp_line_end),
    .bt_rp_line_id          (bt_rp_line_id),
    .bt_rp_line_stream      (bt_rp_line_stream),
    .bt_rp_line_burst       (bt_rp_line_burst),
    .rp_bt_burst_retire     (rp_bt_burst_retire),
    .bt_stream_busy         (bt_stream_busy)
  );

  // R BEATS
  mkc_rt_return #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_RD_TRACKERS (NRD)
  ) u_return (
    .clk                (clk),
    .rst_n              (rst_n),
    .axi_rvalid         (axi_rvalid),
    .axi_rready         (axi_rready),
    .axi_rid            (axi_rid),
    .axi_rdata          (axi_rdata),
    .axi_rresp          (axi_rresp),
    .axi_rlast          (axi_rlast),
    .axi_ruser          (axi_ruser),
    .fe_all_rd_alloc    (fe_all_rd_alloc),
    .rp_bt_line_ready   (rp_bt_line_ready),
    .bt_rp_line_valid   (bt_rp_line_valid),
    .bt_rp_line_has_tag (bt_rp_line_has_tag),
    .bt_rp_line_tag     (bt_rp_line_tag),
    .bt_rp_line_beats   (bt_rp_line_beats),
    .bt_rp_line_end     (bt_rp_line_end),
    .bt_rp_line_id      (bt_rp_line_id),
    .bt_rp_line_stream  (bt_rp_line_stream),
    .bt_rp_line_burst   (bt_rp_line_burst),
    .rp_bt_burst_retire (rp_bt_burst_retire),
    .tt_rp_timed_out    (tt_rp_timed_out),
    .tt_rp_row_error    (tt_rp_row_error),
    .tt_rp_row_poison   (tt_rp_row_poison),
    .rp_tt_read_done    (rp_tt_read_done),
    .rp_rb_read         (rp_rb_read),
    .rp_rb_read_row     (rp_rb_read_row),
    .rb_rp_data_s2      (rb_rp_data_s2),
    .rb_rp_single_s2    (rb_rp_single_s2),
    .rb_rp_double_s2    (rb_rp_double_s2),
    .rp_cu_row_check    (rt_cu_row_check),
    .rp_cu_ecc_err      (rt_cu_err[1])
  );

  // READ BUFFER
  mkc_rt_buffer #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_RD_TRACKERS (NRD)
  ) u_buffer (
    .clk             (clk),
    .rst_n           (rst_n),
    .tt_rb_write     (tt_rb_write),
    .tt_rb_write_row (tt_rb_write_row),
    .fp_rt_rx_data   (fp_rt_rx_data),
    .rp_rb_read      (rp_rb_read),
    .rp_rb_read_row  (rp_rb_read_row),
    .rb_rp_data_s2   (rb_rp_data_s2),
    .rb_rp_single_s2 (rb_rp_single_s2),
    .rb_rp_double_s2 (rb_rp_double_s2)
  );

  assign rt_cu_stream_busy = tt_stream_busy | bt_stream_busy;

  // TIMEOUT ARMING
  // A read line is ready to issue from its split, since its fence has already cleared.
  assign rt_cu_ready.valid = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag;
  assign rt_cu_ready.tag   = fe_all_rd_alloc.tag;

endmodule
