// Checker for the read tracker: R channel rules, per-ID order, tag reuse and the output FIFO.
module mkc_rd_tracker_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64,
  localparam int unsigned ROWS           = LINE_BITS / DATA_WIDTH
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       axi_rvalid,
  input logic                       axi_rready,
  input logic [ID_W-1:0]            axi_rid,
  input logic [DATA_WIDTH-1:0]      axi_rdata,
  input logic [1:0]                 axi_rresp,
  input logic                       axi_rlast,
  input logic [POISON_W-1:0]        axi_ruser,
  input logic                       rt_fe_burst_free_valid,
  input mkc_idx_t                   rt_fe_burst_free_idx,
  input logic                       rt_fe_tag_free_valid,
  input mkc_idx_t                   rt_fe_tag_free_idx,
  input mkc_burst_alloc_t           fe_all_rburst_alloc,
  input mkc_rd_alloc_t              fe_all_rd_alloc,
  input logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  input mkc_idx_event_t             rt_oe_release,
  input logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  input mkc_rx_dat_t                fp_rt_rx_dat,
  input mkc_idx_event_t             cu_rt_timeout,
  input mkc_idx_t                   r_burst,          // burst entry of the beat on R
  input mkc_idx_event_t             read_done,        // last row of a line read from the buffer
  input mkc_idx_event_t             line_timeout,
  input logic                       r_push,
  input logic                       r_push_ready,
  input logic [NUM_RD_TRACKERS-1:0] id_match
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;

  // BURST SHADOW
  logic [NRD-1:0] burst_live;
  logic [NRD-1:0] burst_split_done;
  logic [NRD-1:0] burst_untagged;
  mkc_axi_id_t    burst_id    [NRD];
  longint         burst_seq   [NRD];
  int             burst_total [NRD];
  int             burst_sent  [NRD];
  longint         seq_count;

  logic r_fire;
  assign r_fire = axi_rvalid & axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_live       <= '0;
      burst_split_done <= '0;
      burst_untagged   <= '0;
      seq_count        <= 0;
    end else begin
      if (fe_all_rd_alloc.valid) begin
        burst_total[fe_all_rd_alloc.burst] <= burst_total[fe_all_rd_alloc.burst]
                                            + int'(fe_all_rd_alloc.beats_first)
                                            + int'(fe_all_rd_alloc.beats_second);
        if (fe_all_rd_alloc.last) burst_split_done[fe_all_rd_alloc.burst] <= 1'b1;
        if (!fe_all_rd_alloc.has_tag) burst_untagged[fe_all_rd_alloc.burst] <= 1'b1;
      end
      if (r_fire) begin
        burst_sent[r_burst] <= burst_sent[r_burst] + 1;
        if (axi_rlast) burst_live[r_burst] <= 1'b0;
      end
      if (fe_all_rburst_alloc.valid) begin
        burst_live[fe_all_rburst_alloc.burst]       <= 1'b1;
        burst_split_done[fe_all_rburst_alloc.burst] <= 1'b0;
        burst_untagged[fe_all_rburst_alloc.burst]   <= 1'b0;
        burst_id[fe_all_rburst_alloc.burst]         <= fe_all_rburst_alloc.id;
        burst_seq[fe_all_rburst_alloc.burst]        <= seq_count;
        burst_total[fe_all_rburst_alloc.burst]      <= 0;
        burst_sent[fe_all_rburst_alloc.burst]       <= 0;
        seq_count                                   <= seq_count + 1;
      end
    end
  end

  logic r_last_expected;
  logic r_beyond_end;
  logic r_older_open;

  always_comb begin
    r_last_expected = burst_split_done[r_burst] && (burst_sent[r_burst] + 1 == burst_total[r_burst]);
    r_beyond_end    = burst_split_done[r_burst] && (burst_sent[r_burst] >= burst_total[r_burst]);
    r_older_open    = 1'b0;
    for (int unsigned e = 0; e < NRD; e++) begin
      if (burst_live[e] && mkc_idx_t'(e) != r_burst && burst_id[e] == burst_id[r_burst]
          && burst_seq[e] < burst_seq[r_burst]) begin
        r_older_open = 1'b1;
      end
    end
  end

  // TAG SHADOW
  // A tag is live from its allocation until both its release and its last buffer read.
  logic [NRD-1:0] tag_live;
  logic [NRD-1:0] tag_released;
  logic [NRD-1:0] tag_read_out;
  logic [NRD-1:0] tag_timed_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live      <= '0;
      tag_released  <= '0;
      tag_read_out  <= '0;
      tag_timed_out <= '0;
    end else begin
      for (int unsigned t = 0; t < NRD; t++) begin
        logic released;
        logic read_out;
        released = tag_released[t] | (rt_oe_release.valid && rt_oe_release.tag == mkc_idx_t'(t));
        read_out = tag_read_out[t] | (read_done.valid && read_done.tag == mkc_idx_t'(t));
        if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag
            && fe_all_rd_alloc.tag == mkc_idx_t'(t)) begin
          tag_live[t]      <= 1'b1;
          tag_released[t]  <= 1'b0;
          tag_read_out[t]  <= 1'b0;
          tag_timed_out[t] <= 1'b0;
        end else if (released && read_out) begin
          tag_live[t]      <= 1'b0;
          tag_released[t]  <= 1'b0;
          tag_read_out[t]  <= 1'b0;
          tag_timed_out[t] <= 1'b0;
        end else begin
          tag_released[t] <= released;
          tag_read_out[t] <= read_out;
          if (line_timeout.valid && line_timeout.tag == mkc_idx_t'(t)) tag_timed_out[t] <= 1'b1;
        end
      end
    end
  end

  // R CHANNEL
  property p_r_stable;
    @(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
        {axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_ruser}
    );
  endproperty
  assert property (p_r_stable)
  else $error("R beat changed while stalled");

  property p_rlast_exact;
    @(posedge clk) disable iff (!rst_n) r_fire |-> axi_rlast == r_last_expected;
  endproperty
  assert property (p_rlast_exact)
  else $error("RLAST not on the last beat of burst %0d", r_burst);

  property p_no_extra_beat;
    @(posedge clk) disable iff (!rst_n) r_fire |-> burst_live[r_burst] && !r_beyond_end;
  endproperty
  assert property (p_no_extra_beat)
  else $error("R beat for finished burst %0d", r_burst);

  property p_rid_matches;
    @(posedge clk) disable iff (!rst_n) r_fire |-> axi_rid == burst_id[r_burst];
  endproperty
  assert property (p_rid_matches)
  else $error("RID differs from the AR of burst %0d", r_burst);

  property p_id_order;
    @(posedge clk) disable iff (!rst_n) r_fire |-> !r_older_open;
  endproperty
  assert property (p_id_order)
  else $error("burst %0d overtook an older burst of its ID", r_burst);

  property p_r_queue_room;
    @(posedge clk) disable iff (!rst_n) r_push |-> r_push_ready;
  endproperty
  assert property (p_r_queue_room)
  else $error("R output FIFO overflow");

  // REQUESTS AND TAGS
  property p_no_blocked_request;
    @(posedge clk) disable iff (!rst_n) (rt_fp_req_vec & oe_rt_blocked) == '0;
  endproperty
  assert property (p_no_blocked_request)
  else $error("request from a blocked read");

  property p_no_timed_out_request;
    @(posedge clk) disable iff (!rst_n) (rt_fp_req_vec & tag_timed_out) == '0;
  endproperty
  assert property (p_no_timed_out_request)
  else $error("request from a timed-out read");

  property p_request_live;
    @(posedge clk) disable iff (!rst_n) (rt_fp_req_vec & ~tag_live) == '0;
  endproperty
  assert property (p_request_live)
  else $error("request from a free tag");

  property p_tag_offer_free;
    @(posedge clk) disable iff (!rst_n) rt_fe_tag_free_valid |-> !tag_live[rt_fe_tag_free_idx];
  endproperty
  assert property (p_tag_offer_free)
  else $error("live tag %0d offered", rt_fe_tag_free_idx);

  property p_tag_alloc_free;
    @(posedge clk) disable iff (!rst_n)
      fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag |-> !tag_live[fe_all_rd_alloc.tag];
  endproperty
  assert property (p_tag_alloc_free)
  else $error("tag %0d reused while live", fe_all_rd_alloc.tag);

  property p_release_once;
    @(posedge clk) disable iff (!rst_n)
      rt_oe_release.valid |-> tag_live[rt_oe_release.tag] && !tag_released[rt_oe_release.tag];
  endproperty
  assert property (p_release_once)
  else $error("release of tag %0d not in flight", rt_oe_release.tag);

  property p_read_ready_line;
    @(posedge clk) disable iff (!rst_n)
      read_done.valid |-> tag_live[read_done.tag] && !tag_read_out[read_done.tag]
                          && (tag_released[read_done.tag] || tag_timed_out[read_done.tag]);
  endproperty
  assert property (p_read_ready_line)
  else $error("tag %0d read before its data", read_done.tag);

  // BURST ENTRIES AND INPUT RULES
  property p_burst_offer_free;
    @(posedge clk) disable iff (!rst_n) rt_fe_burst_free_valid |-> !burst_live[rt_fe_burst_free_idx];
  endproperty
  assert property (p_burst_offer_free)
  else $error("live burst entry offered");

  property p_line_of_live_burst;
    @(posedge clk) disable iff (!rst_n)
      fe_all_rd_alloc.valid |-> burst_live[fe_all_rd_alloc.burst]
                                && !burst_split_done[fe_all_rd_alloc.burst];
  endproperty
  assert property (p_line_of_live_burst)
  else $error("line op for a burst not accepted earlier");

  property p_untagged_suffix;
    @(posedge clk) disable iff (!rst_n)
      fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag |-> !burst_untagged[fe_all_rd_alloc.burst];
  endproperty
  assert property (p_untagged_suffix)
  else $error("tagged line after an untagged one in a burst");

  property p_line_beats;
    @(posedge clk) disable iff (!rst_n)
      fe_all_rd_alloc.valid |-> (fe_all_rd_alloc.beats_first != '0)
                                && (ROWS > 1 || (fe_all_rd_alloc.beats_second == '0
                                                 && !fe_all_rd_alloc.first_row));
  endproperty
  assert property (p_line_beats)
  else $error("line op with a bad beat split");

  logic unused_fields;
  assign unused_fields = ^{fe_all_rburst_alloc, fe_all_rd_alloc};

  property p_id_tail_unique;
    @(posedge clk) disable iff (!rst_n) fe_all_rburst_alloc.valid |-> $onehot0(
        id_match
    );
  endproperty
  assert property (p_id_tail_unique)
  else $error("two tail bursts for one ID");

  // COVER POINTS
  // One flit of a two-row line is in, so the next one is its last.
  logic [NUM_RD_TRACKERS-1:0] first_flit_in_q;
  logic                       timeout_flit_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_flit_in_q <= '0;
    end else begin
      if (fp_rt_rx_dat.valid) begin
        first_flit_in_q[fp_rt_rx_dat.tag] <= 1'b1;
      end
      if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag) begin
        first_flit_in_q[fe_all_rd_alloc.tag] <= 1'b0;
      end
    end
  end

  assign timeout_flit_now = fp_rt_rx_dat.valid && (fp_rt_rx_dat.tag == cu_rt_timeout.tag);

  cover_rd_timeout_at_last_flit :
  cover property (@(posedge clk) disable iff (!rst_n)
    cu_rt_timeout.valid && timeout_flit_now && ((ROWS == 1) || first_flit_in_q[cu_rt_timeout.tag]));
  if (ROWS > 1) begin : g_two_rows
    cover_rd_timeout_after_first_flit :
    cover property (@(posedge clk) disable iff (!rst_n)
      cu_rt_timeout.valid && !timeout_flit_now && first_flit_in_q[cu_rt_timeout.tag]);
  end

endmodule

bind mkc_rd_tracker mkc_rd_tracker_checker #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS)
) u_checker (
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
  .fp_rt_rx_dat           (fp_rt_rx_dat),
  .cu_rt_timeout          (cu_rt_timeout),
  .r_burst                (u_return.r_out.burst),
  .read_done              (rp_tt_read_done),
  .line_timeout           (tt_bt_timeout),
  .r_push                 (u_return.valid_s2),
  .r_push_ready           (u_return.r_push_ready),
  .id_match               (u_burst_table.id_match)
);
