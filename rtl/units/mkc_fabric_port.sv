// Fabric port: request lanes, acknowledges, data flits, credits, RX decode and the retry queue.
module mkc_fabric_port
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_SLICES      = 8,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // FABRIC TX
  output logic                       fab_txreq_rd_valid,
  output mkc_fab_req_t               fab_txreq_rd,
  input  logic                       fab_txreq_rd_credit,
  output logic                       fab_txreq_wr_valid,
  output mkc_fab_req_t               fab_txreq_wr,
  input  logic                       fab_txreq_wr_credit,
  output logic                       fab_txrsp_valid,
  output mkc_fab_ack_t               fab_txrsp,
  input  logic                       fab_txrsp_credit,
  output logic                       fab_txdat_valid,
  output mkc_fab_wdat_t              fab_txdat,
  output logic [DATA_WIDTH-1:0]      fab_txdat_data,
  output logic [STRB_W-1:0]          fab_txdat_mask,
  output logic [POISON_W-1:0]        fab_txdat_poison,
  input  logic                       fab_txdat_credit,

  // FABRIC RX
  input  logic                       fab_rxreq_valid,
  input  mkc_fab_rxreq_t             fab_rxreq,
  output logic                       fab_rxreq_credit,
  input  logic                       fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t             fab_rxrsp,
  output logic                       fab_rxrsp_credit,
  input  logic                       fab_rxdat_valid,
  input  mkc_fab_rdat_t              fab_rxdat,
  input  logic [DATA_WIDTH-1:0]      fab_rxdat_data,
  input  logic [POISON_W-1:0]        fab_rxdat_poison,
  output logic                       fab_rxdat_credit,

  // REQUESTS
  input  logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  input  mkc_req_info_t              wt_fp_req_info [NUM_WR_TRACKERS],
  input  logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  input  mkc_req_info_t              rt_fp_req_info [NUM_RD_TRACKERS],
  input  mkc_line_addr_t             oe_all_wr_line_addr [NUM_WR_TRACKERS],
  input  mkc_line_addr_t             oe_all_rd_line_addr [NUM_RD_TRACKERS],
  output mkc_tag_event_t             fp_all_wr_req_sent,
  output mkc_tag_event_t             fp_all_rd_req_sent,

  // WRITE DATA
  input  logic [NUM_WR_TRACKERS-1:0] wt_fp_data_vec,
  output logic                       fp_fe_wbuf_rd_valid,
  output mkc_idx_t                   fp_fe_wbuf_rd_tag,
  output logic                       fp_fe_wbuf_rd_beat,
  input  logic                       fe_fp_wbuf_valid_q,
  input  logic [DATA_WIDTH-1:0]      fe_fp_wbuf_data_q,
  input  logic [STRB_W-1:0]          fe_fp_wbuf_mask_q,
  input  logic [POISON_W-1:0]        fe_fp_wbuf_poison_q,
  input  logic [POISON_W-1:0]        fe_fp_wbuf_ded_q,
  output mkc_data_sent_t             fp_wt_data_sent,

  // ACKNOWLEDGES
  input  mkc_ack_t                   oe_all_ack_q,
  output logic                       fp_oe_ack_credit_ok,

  // RX EVENTS
  output mkc_rx_req_t                fp_all_rx_req,
  output mkc_rx_rsp_t                fp_all_rx_rsp,
  output mkc_rx_dat_t                fp_rt_rx_dat,
  output logic [DATA_WIDTH-1:0]      fp_rt_rx_data,
  output logic [POISON_W-1:0]        fp_rt_rx_poison,
  output mkc_err_event_t             fp_cu_err [FP_ERR_PORTS]
);

  localparam int unsigned NWR = NUM_WR_TRACKERS;
  localparam int unsigned NRD = NUM_RD_TRACKERS;

  logic [NWR-1:0]      retry_wr_resend_vec;
  logic [NRD-1:0]      retry_rd_resend_vec;
  mkc_idx_event_t      retry_wr_pop_now;
  mkc_idx_event_t      retry_rd_pop_now;
  logic                port_credit_grant;
  logic [NWR-1:0]      wr_lane_resend_take_vec;
  logic [NRD-1:0]      rd_lane_resend_take_vec;
  mkc_idx_event_t      retry_wr_link_write;
  mkc_idx_event_t      retry_rd_link_write;
  mkc_tag_t            retry_link_write_data;
  mkc_tag_t            wr_lane_link [NWR];
  mkc_tag_t            rd_lane_link [NRD];
  mkc_idx_event_t      wr_lane_rx_sent;
  mkc_idx_event_t      rd_lane_rx_sent;
  logic                retry_event;
  mkc_slice_t          retry_slice;
  mkc_slice_t          data_slice;
  mkc_slice_t          ack_slice;

  logic [CREDIT_W-1:0] ack_credit_count;
  logic                unused_wbuf_valid;
  logic                link_up_q;

  // LINK STATE
  // Cycle 1 after reset is the first cycle with link_up_q high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= 1'b1;
    end
  end

  // WRITE REQUEST LANE
  mkc_fp_req_lane #(
    .NUM_TAGS   (NWR),
    .TAG_BASE   (0),
    .NUM_SLICES (NUM_SLICES)
  ) u_wr_lane (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_up_q       (link_up_q),
    .req_vec         (wt_fp_req_vec),
    .req_info        (wt_fp_req_info),
    .line_addr       (oe_all_wr_line_addr),
    .req_sent        (fp_all_wr_req_sent),
    .resend_vec      (retry_wr_resend_vec),
    .pop_now         (retry_wr_pop_now),
    .pop_slice       (fab_rxreq.slice),
    .resend_take_vec (wr_lane_resend_take_vec),
    .link_write      (retry_wr_link_write),
    .link_write_data (retry_link_write_data),
    .link_q          (wr_lane_link),
    .fab_valid_q     (fab_txreq_wr_valid),
    .fab_req_q       (fab_txreq_wr),
    .fab_credit      (fab_txreq_wr_credit)
  );

  // READ REQUEST LANE
  mkc_fp_req_lane #(
    .NUM_TAGS   (NRD),
    .TAG_BASE   (NWR),
    .NUM_SLICES (NUM_SLICES)
  ) u_rd_lane (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_up_q       (link_up_q),
    .req_vec         (rt_fp_req_vec),
    .req_info        (rt_fp_req_info),
    .line_addr       (oe_all_rd_line_addr),
    .req_sent        (fp_all_rd_req_sent),
    .resend_vec      (retry_rd_resend_vec),
    .pop_now         (retry_rd_pop_now),
    .pop_slice       (fab_rxreq.slice),
    .resend_take_vec (rd_lane_resend_take_vec),
    .link_write      (retry_rd_link_write),
    .link_write_data (retry_link_write_data),
    .link_q          (rd_lane_link),
    .fab_valid_q     (fab_txreq_rd_valid),
    .fab_req_q       (fab_txreq_rd),
    .fab_credit      (fab_txreq_rd_credit)
  );

  assign wr_lane_rx_sent.valid = fp_all_wr_req_sent.valid;
  assign wr_lane_rx_sent.tag   = fp_all_wr_req_sent.tag;
  assign rd_lane_rx_sent.valid = fp_all_rd_req_sent.valid;
  assign rd_lane_rx_sent.tag   = fp_all_rd_req_sent.tag;

  // WRITE DATA
  mkc_fp_tx_data #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR)
  ) u_tx_data (
    .clk                 (clk),
    .rst_n               (rst_n),
    .link_up_q           (link_up_q),
    .wt_fp_data_vec      (wt_fp_data_vec),
    .fp_wt_data_sent     (fp_wt_data_sent),
    .issue_slice_s1      (data_slice),
    .fp_fe_wbuf_rd_valid (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag   (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat  (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_data_q   (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q   (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q    (fe_fp_wbuf_ded_q),
    .fab_txdat_valid     (fab_txdat_valid),
    .fab_txdat           (fab_txdat),
    .fab_txdat_data      (fab_txdat_data),
    .fab_txdat_mask      (fab_txdat_mask),
    .fab_txdat_poison    (fab_txdat_poison),
    .fab_txdat_credit    (fab_txdat_credit)
  );

  // The buffer read latency is fixed. The returned valid is only checked by the bound checker.
  assign unused_wbuf_valid = fe_fp_wbuf_valid_q;

  // ACKNOWLEDGES
  // A pick of the ordering engine shows on oe_all_ack_q a cycle later and has already been
  // paid for when the next pick asks. The slice is read now because the tag frees after it.
  mkc_fp_tx_credit #(
    .TAKE_W(1)
  ) u_ack_credit (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_up_q  (link_up_q),
    .fab_credit (fab_txrsp_credit),
    .take       (oe_all_ack_q.valid),
    .count_q    (ack_credit_count)
  );

  assign fp_oe_ack_credit_ok = (ack_credit_count > CREDIT_W'(oe_all_ack_q.valid));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_txrsp_valid <= 1'b0;
    end else begin
      fab_txrsp_valid <= oe_all_ack_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (oe_all_ack_q.valid) begin
      fab_txrsp.commit <= oe_all_ack_q.commit;
      fab_txrsp.slice  <= ack_slice;
      fab_txrsp.tag    <= TAG_W'(oe_all_ack_q.tag);
    end
  end

  // RECEIVE
  mkc_fp_rx #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_SLICES      (NUM_SLICES)
  ) u_rx (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_up_q        (link_up_q),
    .fab_rxreq_valid  (fab_rxreq_valid),
    .fab_rxreq        (fab_rxreq),
    .fab_rxreq_credit (fab_rxreq_credit),
    .fab_rxrsp_valid  (fab_rxrsp_valid),
    .fab_rxrsp        (fab_rxrsp),
    .fab_rxrsp_credit (fab_rxrsp_credit),
    .fab_rxdat_valid  (fab_rxdat_valid),
    .fab_rxdat        (fab_rxdat),
    .fab_rxdat_data   (fab_rxdat_data),
    .fab_rxdat_poison (fab_rxdat_poison),
    .fab_rxdat_credit (fab_rxdat_credit),
    .wr_req_sent      (wr_lane_rx_sent),
    .rd_req_sent      (rd_lane_rx_sent),
    .rx_req           (fp_all_rx_req),
    .rx_rsp           (fp_all_rx_rsp),
    .rx_dat           (fp_rt_rx_dat),
    .rx_data          (fp_rt_rx_data),
    .rx_poison        (fp_rt_rx_poison),
    .rx_err_q         (fp_cu_err)
  );

  // REQUEST SLICES
  mkc_fp_slice_table #(
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD)
  ) u_slice_table (
    .clk           (clk),
    .wr_valid      (fab_txreq_wr_valid),
    .wr_tag        (fab_txreq_wr.tag),
    .wr_slice      (fab_txreq_wr.slice),
    .rd_valid      (fab_txreq_rd_valid),
    .rd_tag        (fab_txreq_rd.tag),
    .rd_slice      (fab_txreq_rd.slice),
    .retry_is_read (fp_all_rx_rsp.is_read),
    .retry_index   (fp_all_rx_rsp.tag),
    .retry_slice   (retry_slice),
    .data_index    (fp_fe_wbuf_rd_tag),
    .data_slice    (data_slice),
    .ack_index     (oe_all_ack_q.tag),
    .ack_slice     (ack_slice)
  );

  // RETRY QUEUE
  // Credit grants are matched in their arrival cycle, ahead of the input register. A slice
  // past NUM_SLICES is left to the decode stage, which reports it.
  assign port_credit_grant = fab_rxreq_valid & (fab_rxreq.kind == FAB_CREDIT_GRANT) &
                             ({1'b0, fab_rxreq.slice} < (SLICE_W + 1)'(NUM_SLICES));
  assign retry_event       = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_RETRY);

  mkc_fp_retry_queue #(
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_SLICES      (NUM_SLICES)
  ) u_retry_queue (
    .clk           (clk),
    .rst_n         (rst_n),
    .retry_valid   (retry_event),
    .retry_is_read (fp_all_rx_rsp.is_read),
    .retry_index   (fp_all_rx_rsp.tag),
    .retry_slice   (retry_slice),
    .grant_valid   (port_credit_grant),
    .grant_slice   (fab_rxreq.slice),
    .wr_resend_vec (retry_wr_resend_vec),
    .rd_resend_vec (retry_rd_resend_vec),
    .wr_pop_now    (retry_wr_pop_now),
    .rd_pop_now    (retry_rd_pop_now),
    .wr_take_vec   (wr_lane_resend_take_vec),
    .rd_take_vec   (rd_lane_resend_take_vec),
    .wr_link_write   (retry_wr_link_write),
    .rd_link_write   (retry_rd_link_write),
    .link_write_data (retry_link_write_data),
    .wr_link         (wr_lane_link),
    .rd_link         (rd_lane_link)
  );

endmodule
