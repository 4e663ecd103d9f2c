// Read burst entries, their line lists, per-ID order and the line pick.
module mkc_rt_burst_table
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  localparam int unsigned TAG_SEL_W      = $clog2(NUM_RD_TRACKERS),
  localparam int unsigned BURST_BEATS_W  = LEN_W + 1
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // ALLOCATION
  output logic                       rt_fe_burst_free_valid,
  output mkc_idx_t                   rt_fe_burst_free_idx,
  input  mkc_burst_alloc_t           fe_all_rburst_alloc,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,
  output logic [NUM_RD_TRACKERS-1:0] bt_tt_relaxed,

  // LINE STATUS
  input  logic [NUM_RD_TRACKERS-1:0] tt_bt_ready,
  input  mkc_idx_event_t             tt_bt_done,
  input  mkc_idx_event_t             tt_bt_timeout,

  // LINE PICK
  input  logic                       rp_bt_line_ready,
  output logic                       bt_rp_line_valid,
  output logic                       bt_rp_line_has_tag,
  output mkc_idx_t                   bt_rp_line_tag,
  output logic [BURST_BEATS_W-1:0]   bt_rp_line_beats,  // beats of untagged lines
  output logic                       bt_rp_line_end,    // last line of the burst
  output mkc_axi_id_t                bt_rp_line_id,
  output mkc_stream_t                bt_rp_line_stream,
  output mkc_idx_t                   bt_rp_line_burst,
  input  mkc_idx_event_t             rp_bt_burst_retire,

  output logic [NUM_STREAMS-1:0]     bt_stream_busy
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;

  typedef struct packed {
    logic     valid;
    mkc_idx_t tag;
    logic     ready;   // all data in or timed out
    logic     last;    // last line of the burst
  } line_ref_t;

  // BURST ENTRIES
  logic [NRD-1:0]           live_q;        // held until the last beat leaves R
  logic [NRD-1:0]           active_q;      // lines still to pick
  logic [NRD-1:0]           waiting_q;     // an older burst of the same ID is still picking
  logic [NRD-1:0]           id_tail_q;
  logic [NRD-1:0]           split_done_q;
  logic [NRD-1:0]           relaxed_q;
  mkc_idx_t                 pred_q           [NRD];
  mkc_axi_id_t              id_q             [NRD];
  mkc_stream_t              stream_q         [NRD];

  // LINE LISTS
  // Every burst keeps its first two tagged lines in flops, so the pick never looks
  // through the tag arrays. The rest hang off link_q and are fetched one cycle
  // after the head moves.
  line_ref_t                head_q           [NRD];
  line_ref_t                head_d           [NRD];
  line_ref_t                second_q         [NRD];
  line_ref_t                second_d         [NRD];
  logic [NRD-1:0]           list_en;
  mkc_idx_t                 tail_q           [NRD];
  logic [NRD-1:0]           untagged_q;    // untagged beats wait
  logic [BURST_BEATS_W-1:0] untagged_beats_q [NRD];
  logic [BURST_BEATS_W-1:0] untagged_beats_d [NRD];
  logic [NRD-1:0]           untagged_en;
  mkc_idx_t                 link_q           [NRD];  // by tag
  logic [NRD-1:0]           link_valid_q;
  logic [NRD-1:0]           last_q;

  logic                     lookup_valid_q;
  mkc_idx_t                 lookup_burst_q;
  logic [TAG_SEL_W-1:0]     lookup_tag_q;

  // EVENT DECODE
  logic [TAG_SEL_W-1:0]     op_burst_sel;
  logic [TAG_SEL_W-1:0]     op_tag_sel;
  logic                     op_tagged;
  logic [BURST_BEATS_W-1:0] op_beats;
  logic [NRD-1:0]           arrive_vec;
  logic [NRD-1:0]           burst_alloc_vec;
  logic [NRD-1:0]           retire_vec;

  assign op_burst_sel = TAG_SEL_W'(fe_all_rd_alloc.burst);
  assign op_tag_sel   = TAG_SEL_W'(fe_all_rd_alloc.tag);
  assign op_tagged    = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag;
  assign op_beats     = BURST_BEATS_W'(fe_all_rd_alloc.beats_first)
                      + BURST_BEATS_W'(fe_all_rd_alloc.beats_second);

  always_comb begin
    for (int unsigned b = 0; b < NRD; b++) begin
      arrive_vec[b]      = fe_all_rd_alloc.valid & (fe_all_rd_alloc.burst == mkc_idx_t'(b));
      burst_alloc_vec[b] = fe_all_rburst_alloc.valid
                         & (fe_all_rburst_alloc.burst == mkc_idx_t'(b));
      retire_vec[b]      = rp_bt_burst_retire.valid & (rp_bt_burst_retire.tag == mkc_idx_t'(b));
    end
  end

  // READY HITS
  // Lines that become ready this cycle update the copies held by the bursts.
  logic [NRD-1:0] head_hit;
  logic [NRD-1:0] second_hit;

  function automatic logic ready_hit(mkc_idx_t tag, mkc_idx_event_t done, mkc_idx_event_t timeout);
    return (done.valid & (done.tag == tag)) | (timeout.valid & (timeout.tag == tag));
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < NRD; b++) begin
      head_hit[b]   = ready_hit(head_q[b].tag, tt_bt_done, tt_bt_timeout);
      second_hit[b] = ready_hit(second_q[b].tag, tt_bt_done, tt_bt_timeout);
    end
  end

  // NEXT LINE LOOKUP
  // The burst picked last cycle has a new head and needs the line behind it.
  logic [TAG_SEL_W-1:0] lookup_sel;
  logic [TAG_SEL_W-1:0] lookup_link_sel;
  line_ref_t            lookup_line;

  assign lookup_sel      = lookup_tag_q;
  assign lookup_link_sel = TAG_SEL_W'(link_q[lookup_sel]);

  always_comb begin
    lookup_line.valid = lookup_valid_q & link_valid_q[lookup_sel];
    lookup_line.tag   = link_q[lookup_sel];
    lookup_line.ready = tt_bt_ready[lookup_link_sel]
                      | ready_hit(link_q[lookup_sel], tt_bt_done, tt_bt_timeout);
    lookup_line.last  = last_q[lookup_link_sel];
  end

  // CANDIDATES AND PICK
  logic [NRD-1:0]       candidate;
  logic [NRD-1:0]       end_flag;
  logic                 pick_valid;
  logic [NRD-1:0]       pick_onehot;
  logic [TAG_SEL_W-1:0] pick_sel;
  mkc_idx_t             pick_index;
  logic [NRD-1:0]       end_pick;
  logic                 end_pick_valid;
  logic [NRD-1:0]       pred_release;  // predecessor picked its last line last cycle

  always_comb begin
    for (int unsigned b = 0; b < NRD; b++) begin
      end_flag[b]  = head_q[b].valid ? head_q[b].last : split_done_q[b];
      candidate[b] = rp_bt_line_ready & active_q[b] & (~waiting_q[b] | pred_release[b])
                   & (head_q[b].valid ? head_q[b].ready : untagged_q[b]);
    end
  end

  mkc_rr_arbiter #(
    .N(NRD)
  ) u_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (candidate),
    .take_i  (pick_valid),
    .valid_o (pick_valid),
    .grant_o (pick_onehot),
    .index_o (pick_sel)
  );

  assign pick_index     = mkc_idx_t'(pick_sel);
  assign end_pick       = pick_onehot & end_flag;
  assign end_pick_valid = |end_pick;

  // UNTAGGED BEATS
  // Only the arriving burst adds beats, so one adder serves every entry.
  logic [NRD-1:0]           untagged_arrive;
  logic [BURST_BEATS_W-1:0] arrive_beats_sum;

  assign untagged_arrive  = arrive_vec & {NRD{~fe_all_rd_alloc.has_tag}};
  assign arrive_beats_sum = untagged_beats_q[op_burst_sel] + op_beats;

  // LIST UPDATE
  line_ref_t      fresh_line;
  line_ref_t      next_head    [NRD];
  line_ref_t      next_second  [NRD];
  logic [NRD-1:0] advance;
  logic [NRD-1:0] untagged_pick;

  always_comb begin
    fresh_line.valid = op_tagged;
    fresh_line.tag   = fe_all_rd_alloc.tag;
    fresh_line.ready = 1'b0;
    fresh_line.last  = fe_all_rd_alloc.last;

    for (int unsigned b = 0; b < NRD; b++) begin
      // list after this cycle's arrival
      next_head[b]       = head_q[b];
      next_head[b].ready = head_q[b].ready | head_hit[b];
      if (!head_q[b].valid) begin
        next_head[b]       = fresh_line;
        next_head[b].valid = op_tagged & arrive_vec[b];
      end

      if (lookup_valid_q && (lookup_burst_q == mkc_idx_t'(b))) begin
        next_second[b] = lookup_line.valid ? lookup_line : fresh_line;
        next_second[b].valid = lookup_line.valid | (op_tagged & arrive_vec[b]);
      end else if (second_q[b].valid) begin
        next_second[b]       = second_q[b];
        next_second[b].ready = second_q[b].ready | second_hit[b];
      end else begin
        next_second[b]       = fresh_line;
        next_second[b].valid = head_q[b].valid & op_tagged & arrive_vec[b];
      end

      // A tagged pick moves the second line up. The line behind it comes from the lookup
      // in the next cycle.
      advance[b]       = pick_onehot[b] & head_q[b].valid;
      untagged_pick[b] = pick_onehot[b] & ~head_q[b].valid;
      if (burst_alloc_vec[b]) begin
        head_d[b]   = '0;
        second_d[b] = '0;
      end else if (advance[b]) begin
        head_d[b]   = next_second[b];
        second_d[b] = '0;
      end else begin
        head_d[b]   = next_head[b];
        second_d[b] = next_second[b];
      end
      list_en[b] = burst_alloc_vec[b] | arrive_vec[b] | pick_onehot[b] | head_hit[b]
                 | second_hit[b] | (lookup_valid_q & (lookup_burst_q == mkc_idx_t'(b)));

      if (untagged_pick[b] | burst_alloc_vec[b]) begin
        untagged_beats_d[b] = untagged_arrive[b] ? op_beats : '0;
      end else begin
        untagged_beats_d[b] = arrive_beats_sum;
      end
      untagged_en[b] = burst_alloc_vec[b] | untagged_arrive[b] | untagged_pick[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NRD; b++) begin
        head_q[b]   <= '0;
        second_q[b] <= '0;
      end
      untagged_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NRD; b++) begin
        if (list_en[b]) begin
          head_q[b]   <= head_d[b];
          second_q[b] <= second_d[b];
        end
        if (untagged_en[b]) begin
          untagged_q[b] <= ~burst_alloc_vec[b]
                         & ((untagged_q[b] & ~untagged_pick[b])
                          | (arrive_vec[b] & ~fe_all_rd_alloc.has_tag));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NRD; b++) begin
      if (untagged_en[b]) begin
        untagged_beats_q[b] <= untagged_beats_d[b];
      end
      if (arrive_vec[b] & fe_all_rd_alloc.has_tag) begin
        tail_q[b] <= fe_all_rd_alloc.tag;
      end
    end
  end

  // LINKS
  // A tagged line joins the tail of its burst, and a new tag starts without a successor.
  logic                 link_write;
  logic [TAG_SEL_W-1:0] link_sel;

  assign link_write = op_tagged & head_q[op_burst_sel].valid;
  assign link_sel   = TAG_SEL_W'(tail_q[op_burst_sel]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= '0;
    end else begin
      if (link_write) begin
        link_valid_q[link_sel] <= 1'b1;
      end
      if (op_tagged) begin
        link_valid_q[op_tag_sel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_write) begin
      link_q[link_sel] <= fe_all_rd_alloc.tag;
    end
    if (op_tagged) begin
      last_q[op_tag_sel] <= fe_all_rd_alloc.last;
    end
  end

  // LOOKUP REGISTER
  logic     lookup_valid_d;
  mkc_idx_t lookup_tag_d;

  always_comb begin
    lookup_valid_d = 1'b0;
    lookup_tag_d   = '0;
    for (int unsigned b = 0; b < NRD; b++) begin
      lookup_valid_d |= advance[b] & next_second[b].valid;
      lookup_tag_d |= pick_onehot[b] ? next_second[b].tag : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_d) begin
      lookup_burst_q <= pick_index;
      lookup_tag_q   <= TAG_SEL_W'(lookup_tag_d);
    end
  end

  // PER-ID ORDER
  // A new burst waits behind the tail burst of its ID. The tail bit clears when that
  // burst picks its last line, and the successor is woken from a register in the next
  // cycle. The wake bypasses waiting_q in the candidate, so same-ID bursts still follow
  // back to back while the compare stays off the pick path.
  logic           leave_valid_q;
  mkc_idx_t       leave_burst_q;
  logic [NRD-1:0] id_match;
  logic           pred_found;
  mkc_idx_t       pred_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_valid_q <= 1'b0;
    end else begin
      leave_valid_q <= end_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (end_pick_valid) begin
      leave_burst_q <= pick_index;
    end
  end

  always_comb begin
    pred_index = '0;
    for (int unsigned b = 0; b < NRD; b++) begin
      id_match[b] = live_q[b] & id_tail_q[b] & (id_q[b] == fe_all_rburst_alloc.id);
      pred_index |= id_match[b] ? mkc_idx_t'(b) : '0;
      pred_release[b] = leave_valid_q & (pred_q[b] == leave_burst_q);
    end
    pred_found = |id_match;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      active_q     <= '0;
      waiting_q    <= '0;
      id_tail_q    <= '0;
      split_done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NRD; b++) begin
        if (burst_alloc_vec[b] | retire_vec[b]) begin
          live_q[b] <= burst_alloc_vec[b];
        end
        if (burst_alloc_vec[b] | end_pick[b]) begin
          active_q[b] <= burst_alloc_vec[b];
        end
        if (burst_alloc_vec[b] | pred_release[b]) begin
          waiting_q[b] <= burst_alloc_vec[b] & pred_found;
        end
        if (burst_alloc_vec[b] | end_pick[b] | (fe_all_rburst_alloc.valid & id_match[b])) begin
          id_tail_q[b] <= burst_alloc_vec[b];
        end
        if (burst_alloc_vec[b] | (arrive_vec[b] & fe_all_rd_alloc.last)) begin
          split_done_q[b] <= ~burst_alloc_vec[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NRD; b++) begin
      if (burst_alloc_vec[b]) begin
        pred_q[b]    <= pred_index;
        id_q[b]      <= fe_all_rburst_alloc.id;
        stream_q[b]  <= fe_all_rburst_alloc.stream;
        relaxed_q[b] <= fe_all_rburst_alloc.relaxed;
      end
    end
  end

  // PICKED LINE
  always_comb begin
    bt_rp_line_has_tag = 1'b0;
    bt_rp_line_tag     = '0;
    bt_rp_line_beats   = '0;
    bt_rp_line_id      = '0;
    bt_rp_line_stream  = '0;
    for (int unsigned b = 0; b < NRD; b++) begin
      bt_rp_line_has_tag |= pick_onehot[b] & head_q[b].valid;
      bt_rp_line_tag |= pick_onehot[b] ? head_q[b].tag : '0;
      bt_rp_line_beats |= pick_onehot[b] ? untagged_beats_q[b] : '0;
      bt_rp_line_id |= pick_onehot[b] ? id_q[b] : '0;
      bt_rp_line_stream |= pick_onehot[b] ? stream_q[b] : '0;
    end
  end

  assign bt_rp_line_valid = pick_valid;
  assign bt_rp_line_end   = end_pick_valid;
  assign bt_rp_line_burst = pick_index;

  // FREE ENTRY OFFER AND STATUS
  logic [TAG_SEL_W-1:0] free_sel;
  logic [NRD-1:0]       free_onehot;

  mkc_find_first #(
    .N(NRD)
  ) u_free_burst (
    .req_i    (~live_q),
    .valid_o  (rt_fe_burst_free_valid),
    .onehot_o (free_onehot),
    .index_o  (free_sel)
  );

  assign rt_fe_burst_free_idx = mkc_idx_t'(free_sel);
  assign bt_tt_relaxed        = relaxed_q;

  // STREAM BUSY
  // Each stream counts its live bursts, so no entry is compared against every stream.
  localparam int unsigned LIVE_COUNT_W = $clog2(NRD + 1);

  logic [LIVE_COUNT_W-1:0] stream_live_q [NUM_STREAMS];
  mkc_stream_t             retire_stream;

  assign retire_stream = stream_q[TAG_SEL_W'(rp_bt_burst_retire.tag)];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_busy
    logic stream_up;
    logic stream_down;

    assign stream_up   = fe_all_rburst_alloc.valid & (fe_all_rburst_alloc.stream == mkc_stream_t'(s));
    assign stream_down = rp_bt_burst_retire.valid & (retire_stream == mkc_stream_t'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_live_q[s] <= '0;
      end else if (stream_up != stream_down) begin
        stream_live_q[s] <= stream_up ? stream_live_q[s] + 1'b1 : stream_live_q[s] - 1'b1;
      end
    end

    assign bt_stream_busy[s] = stream_live_q[s] != '0;
  end

  logic unused_inputs;
  assign unused_inputs = ^{fe_all_rburst_alloc.nosnoop, fe_all_rburst_alloc.err,
                           fe_all_rburst_alloc.b_late, fe_all_rburst_alloc.aw_ahead,
                           fe_all_rd_alloc.line_addr, fe_all_rd_alloc.stream,
                           fe_all_rd_alloc.nosnoop, fe_all_rd_alloc.first_row,
                           free_onehot};

endmodule
