// Write trackers, the write burst table and B ordering.
module mkc_wr_tracker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // AXI WRITE RESPONSE
  output logic                       axi_bvalid,
  input  logic                       axi_bready,
  output logic [ID_W-1:0]            axi_bid,
  output logic [1:0]                 axi_bresp,

  // CONFIGURATION

  // FRONT END
  output logic                       wt_fe_burst_free_valid,
  output mkc_idx_t                   wt_fe_burst_free_idx,
  output logic                       wt_fe_tag_free_valid,
  output mkc_idx_t                   wt_fe_tag_free_idx,
  input  mkc_burst_alloc_t           fe_all_wburst_alloc,
  input  mkc_wr_alloc_t              fe_all_wr_alloc,
  input  mkc_wline_t                 fe_wt_wline,

  // ORDERING ENGINE
  input  logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  input  logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,
  input  mkc_ack_t                   oe_all_ack_q,
  output logic [NUM_WR_TRACKERS-1:0] wt_oe_cmp_ok_vec,
  output logic [NUM_WR_TRACKERS-1:0] wt_oe_abort_ack_vec,
  output mkc_idx_event_t             wt_oe_drop_retire,

  // FABRIC PORT
  output logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  output mkc_req_info_t              wt_fp_req_info [NUM_WR_TRACKERS],
  output logic [NUM_WR_TRACKERS-1:0] wt_fp_data_vec,
  input  mkc_tag_event_t             fp_all_wr_req_sent,
  input  mkc_data_sent_t             fp_wt_data_sent,
  input  mkc_rx_req_t                fp_all_rx_req,
  input  mkc_rx_rsp_t                fp_all_rx_rsp,

  // CONTAINMENT
  input  mkc_idx_event_t             cu_wt_timeout,
  input  mkc_abort_t                 cu_all_abort,
  output mkc_idx_event_t             wt_cu_ready,
  output mkc_fail_t                  wt_cu_fail [FAIL_PORTS],
  output mkc_err_event_t             wt_cu_err [WT_ERR_PORTS],
  output logic [NUM_WR_TRACKERS-1:0] wt_cu_wait_vec,
  output logic [NUM_STREAMS-1:0]     wt_cu_stream_busy
);

  localparam int unsigned INDEX_W = (NUM_WR_TRACKERS > 1) ? $clog2(NUM_WR_TRACKERS) : 1;

  // EVENT DECODE
  logic [NUM_WR_TRACKERS-1:0] alloc_hit;
  logic [NUM_WR_TRACKERS-1:0] wline_hit;
  logic [NUM_WR_TRACKERS-1:0] sent_hit;
  logic [NUM_WR_TRACKERS-1:0] grant_hit;
  logic [NUM_WR_TRACKERS-1:0] retry_hit;
  logic [NUM_WR_TRACKERS-1:0] data_hit;
  logic [NUM_WR_TRACKERS-1:0] completion_hit;
  logic [NUM_WR_TRACKERS-1:0] timeout_hit;
  logic [NUM_WR_TRACKERS-1:0] ack_hit;
  logic [NUM_WR_TRACKERS-1:0] broadcast_hit;
  logic [NUM_WR_TRACKERS-1:0] drop_hit;
  logic                       grant_event;
  logic                       retry_event;
  logic                       completion_event;
  logic                       completion_ok;

  // LINE STATE
  logic [NUM_WR_TRACKERS-1:0] line_live;
  logic [NUM_WR_TRACKERS-1:0] drop_candidate;
  logic [NUM_WR_TRACKERS-1:0] completion_taken;
  logic [NUM_WR_TRACKERS-1:0] completion_unexpected;
  logic [NUM_WR_TRACKERS-1:0] ded_taken;
  logic [NUM_WR_TRACKERS-1:0] timeout_taken;
  logic [NUM_WR_TRACKERS-1:0] timeout_unsent;
  logic [NUM_WR_TRACKERS-1:0] line_timed_out;
  mkc_stream_t                line_stream [NUM_WR_TRACKERS];
  mkc_idx_t                   line_burst [NUM_WR_TRACKERS];

  // DROP PICK
  logic                       drop_found;
  logic [NUM_WR_TRACKERS-1:0] drop_pick;
  logic [INDEX_W-1:0]         drop_index;
  mkc_idx_t                   drop_burst_d;
  logic                       drop_answered_d;
  logic                       drop_valid_q;
  mkc_idx_t                   drop_tag_q;
  mkc_idx_t                   drop_burst_q;
  logic                       drop_answered_q;

  // SELECTED ATTRIBUTES
  mkc_idx_t                   ack_burst;
  mkc_stream_t                completion_stream;
  mkc_stream_t                unexpected_stream;
  mkc_stream_t                data_stream;
  mkc_stream_t                timeout_stream;
  mkc_idx_t                   timeout_burst;
  logic                       tag_free_found;
  logic [INDEX_W-1:0]         tag_free_index;
  logic [NUM_WR_TRACKERS-1:0] unused_tag_onehot;
  logic [NUM_STREAMS-1:0]     burst_stream_busy;
  logic [NUM_STREAMS-1:0]     line_stream_busy;

  assign grant_event      = fp_all_rx_req.valid & (fp_all_rx_req.kind == FAB_DBGRANT) &
                            ~fp_all_rx_req.is_read;
  assign retry_event      = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_RETRY) &
                            ~fp_all_rx_rsp.is_read;
  assign completion_event = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_COMPLETION) &
                            ~fp_all_rx_rsp.is_read;
  assign completion_ok    = (fp_all_rx_rsp.status == FAB_OK);

  for (genvar i = 0; i < NUM_WR_TRACKERS; i++) begin : g_decode
    localparam mkc_idx_t INDEX = mkc_idx_t'(i);

    assign alloc_hit[i]      = fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag &
                               (fe_all_wr_alloc.tag == INDEX);
    assign wline_hit[i]      = fe_wt_wline.valid & fe_wt_wline.has_tag & (fe_wt_wline.tag == INDEX);
    assign sent_hit[i]       = fp_all_wr_req_sent.valid & (fp_all_wr_req_sent.tag == INDEX);
    assign grant_hit[i]      = grant_event & (fp_all_rx_req.tag == INDEX);
    assign retry_hit[i]      = retry_event & (fp_all_rx_rsp.tag == INDEX);
    assign data_hit[i]       = fp_wt_data_sent.valid & (fp_wt_data_sent.tag == INDEX);
    assign completion_hit[i] = completion_event & (fp_all_rx_rsp.tag == INDEX);
    assign timeout_hit[i]    = cu_wt_timeout.valid & (cu_wt_timeout.tag == INDEX);
    assign ack_hit[i]        = oe_all_ack_q.valid & (oe_all_ack_q.tag == INDEX);
    assign broadcast_hit[i]  = cu_all_abort.valid & (cu_all_abort.tag == INDEX);
    assign drop_hit[i]       = drop_valid_q & (drop_tag_q == INDEX);
  end

  // LINES
  for (genvar i = 0; i < NUM_WR_TRACKERS; i++) begin : g_line
    mkc_wt_line u_line (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_hit             (alloc_hit[i]),
      .alloc_stream          (fe_all_wr_alloc.stream),
      .alloc_burst           (fe_all_wr_alloc.burst),
      .alloc_relaxed         (fe_all_wr_alloc.relaxed),
      .alloc_nosnoop         (fe_all_wr_alloc.nosnoop),
      .wline_hit             (wline_hit[i]),
      .wline_full            (fe_wt_wline.full),
      .sent_hit              (sent_hit[i]),
      .sent_resend           (fp_all_wr_req_sent.resend),
      .grant_hit             (grant_hit[i]),
      .retry_hit             (retry_hit[i]),
      .data_hit              (data_hit[i]),
      .data_ded              (fp_wt_data_sent.ded),
      .completion_hit        (completion_hit[i]),
      .completion_ok         (completion_ok),
      .timeout_hit           (timeout_hit[i]),
      .abort_hit             (oe_wt_abort_vec[i]),
      .broadcast_hit         (broadcast_hit[i]),
      .drop_pick             (drop_pick[i]),
      .retire_hit            (ack_hit[i] | drop_hit[i]),
      .blocked               (oe_wt_blocked[i]),
      .live                  (line_live[i]),
      .request               (wt_fp_req_vec[i]),
      .request_info          (wt_fp_req_info[i]),
      .data_request          (wt_fp_data_vec[i]),
      .cmp_ok                (wt_oe_cmp_ok_vec[i]),
      .abort_ack             (wt_oe_abort_ack_vec[i]),
      .waiting               (wt_cu_wait_vec[i]),
      .drop_candidate        (drop_candidate[i]),
      .stream                (line_stream[i]),
      .burst                 (line_burst[i]),
      .completion_taken      (completion_taken[i]),
      .completion_unexpected (completion_unexpected[i]),
      .ded_taken             (ded_taken[i]),
      .timeout_taken         (timeout_taken[i]),
      .timeout_unsent        (timeout_unsent[i]),
      .timed_out             (line_timed_out[i])
    );
  end

  // FREE TAG OFFER
  mkc_find_first #(
    .N(NUM_WR_TRACKERS)
  ) u_tag_free (
    .req_i    (~line_live),
    .valid_o  (tag_free_found),
    .onehot_o (unused_tag_onehot),
    .index_o  (tag_free_index)
  );

  assign wt_fe_tag_free_valid = tag_free_found;
  assign wt_fe_tag_free_idx   = mkc_idx_t'(tag_free_index);

  // DROP RETIRE
  // The pick is registered, and the line waits in its drop state until the pulse frees it.
  mkc_find_first #(
    .N(NUM_WR_TRACKERS)
  ) u_drop (
    .req_i    (drop_candidate),
    .valid_o  (drop_found),
    .onehot_o (drop_pick),
    .index_o  (drop_index)
  );

  always_comb begin
    drop_burst_d    = '0;
    drop_answered_d = 1'b0;
    for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
      if (drop_pick[i]) begin
        drop_burst_d |= line_burst[i];
        drop_answered_d |= line_timed_out[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_found;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_found) begin
      drop_tag_q      <= mkc_idx_t'(drop_index);
      drop_burst_q    <= drop_burst_d;
      drop_answered_q <= drop_answered_d;
    end
  end

  assign wt_oe_drop_retire.valid = drop_valid_q;
  assign wt_oe_drop_retire.tag   = drop_tag_q;

  // TIMEOUT ARMING
  // A line is ready to issue once its W data is in the buffer.
  assign wt_cu_ready.valid = fe_wt_wline.valid & fe_wt_wline.has_tag;
  assign wt_cu_ready.tag   = fe_wt_wline.tag;

  // ATTRIBUTE SELECT
  always_comb begin
    ack_burst         = '0;
    completion_stream = '0;
    unexpected_stream = '0;
    data_stream       = '0;
    timeout_stream    = '0;
    timeout_burst     = '0;
    for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
      if (ack_hit[i]) begin
        ack_burst |= line_burst[i];
      end
      if (completion_hit[i]) begin
        completion_stream |= line_stream[i];
      end
      if (completion_hit[i] && line_live[i]) begin
        unexpected_stream |= line_stream[i];
      end
      if (data_hit[i]) begin
        data_stream |= line_stream[i];
      end
      if (timeout_hit[i]) begin
        timeout_stream |= line_stream[i];
        timeout_burst |= line_burst[i];
      end
    end
  end

  // FAILURES
  assign wt_cu_fail[0].valid  = |(completion_taken & ~{NUM_WR_TRACKERS{completion_ok}});
  assign wt_cu_fail[0].tag    = fp_all_rx_rsp.tag;
  assign wt_cu_fail[0].stream = completion_stream;
  assign wt_cu_fail[0].kind   = (fp_all_rx_rsp.status == FAB_DATA_ERR) ? ERR_WR_CMP_DATA :
                                                                        ERR_WR_CMP_NONDATA;

  assign wt_cu_fail[1].valid  = |ded_taken;
  assign wt_cu_fail[1].tag    = fp_wt_data_sent.tag;
  assign wt_cu_fail[1].stream = data_stream;
  assign wt_cu_fail[1].kind   = ERR_WBUF_DED;

  assign wt_cu_fail[2].valid  = |timeout_taken;
  assign wt_cu_fail[2].tag    = cu_wt_timeout.tag;
  assign wt_cu_fail[2].stream = timeout_stream;
  assign wt_cu_fail[2].kind   = ERR_WR_TIMEOUT;

  // PROTOCOL ERRORS
  assign wt_cu_err[0].valid     = |completion_unexpected;
  assign wt_cu_err[0].kind      = ERR_PROTOCOL;
  assign wt_cu_err[0].stream    = unexpected_stream;
  assign wt_cu_err[0].tag_valid = 1'b1;
  assign wt_cu_err[0].is_read   = 1'b0;
  assign wt_cu_err[0].tag       = fp_all_rx_rsp.tag;

  // BURST TABLE
  mkc_wt_burst_table #(
    .NUM_BURSTS  (NUM_WR_TRACKERS),
    .NUM_STREAMS (NUM_STREAMS)
  ) u_burst_table (
    .clk           (clk),
    .rst_n         (rst_n),
    .axi_bvalid    (axi_bvalid),
    .axi_bready    (axi_bready),
    .axi_bid       (axi_bid),
    .axi_bresp     (axi_bresp),
    .free_valid    (wt_fe_burst_free_valid),
    .free_idx      (wt_fe_burst_free_idx),
    .alloc_valid   (fe_all_wburst_alloc.valid),
    .alloc_burst   (fe_all_wburst_alloc.burst),
    .alloc_id      (fe_all_wburst_alloc.id),
    .alloc_stream  (fe_all_wburst_alloc.stream),
    .alloc_err     (fe_all_wburst_alloc.err),
    .alloc_b_late  (fe_all_wburst_alloc.b_late),
    .op_valid      (fe_all_wr_alloc.valid),
    .op_burst      (fe_all_wr_alloc.burst),
    .op_has_tag    (fe_all_wr_alloc.has_tag),
    .op_last       (fe_all_wr_alloc.last),
    .wlast_valid   (fe_wt_wline.valid & fe_wt_wline.wlast),
    .wlast_burst   (fe_wt_wline.burst),
    .ack_valid     (oe_all_ack_q.valid),
    .ack_commit    (oe_all_ack_q.commit),
    .ack_burst     (ack_burst),
    .drop_valid    (drop_valid_q),
    .drop_burst    (drop_burst_q),
    .drop_answered (drop_answered_q),
    .answer_valid  (|timeout_unsent),
    .answer_burst  (timeout_burst),
    .stream_busy   (burst_stream_busy)
  );

  // STREAM BUSY
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_busy
    logic [NUM_WR_TRACKERS-1:0] member;

    for (genvar i = 0; i < NUM_WR_TRACKERS; i++) begin : g_member
      assign member[i] = line_live[i] & (line_stream[i] == mkc_stream_t'(s));
    end

    assign line_stream_busy[s] = |member;
  end

  assign wt_cu_stream_busy = line_stream_busy | burst_stream_busy;

  // UNUSED FIELDS
  // Ordering bits, line address and slice are taken by other units.
  logic unused_fields;
  assign unused_fields = ^{fe_all_wburst_alloc.relaxed,
                           fe_all_wburst_alloc.nosnoop,
                           fe_all_wburst_alloc.aw_ahead,
                           fe_all_wr_alloc.line_addr,
                           fp_all_rx_req.slice,
                           fp_all_rx_rsp.slice,
                           cu_all_abort.stream};

endmodule
