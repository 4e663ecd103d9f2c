// Read line state machines, arriving data checks and the free tag offer.
module mkc_rt_tag_table
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64,
  localparam int unsigned ROWS           = LINE_BITS / DATA_WIDTH,
  localparam int unsigned TAG_SEL_W      = $clog2(NUM_RD_TRACKERS),
  localparam int unsigned ROW_ADDR_W     = $clog2(NUM_RD_TRACKERS * ROWS)
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // ALLOCATION
  output logic                       rt_fe_tag_free_valid,
  output mkc_idx_t                   rt_fe_tag_free_idx,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,
  input  logic [NUM_RD_TRACKERS-1:0] bt_tt_relaxed,

  // REQUESTS
  input  logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  output logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  output mkc_req_info_t              rt_fp_req_info      [NUM_RD_TRACKERS],
  input  mkc_tag_event_t             fp_all_rd_req_sent,
  input  mkc_rx_rsp_t                fp_all_rx_rsp,

  // ARRIVING DATA
  input  mkc_rx_dat_t                fp_rt_rx_dat,
  input  logic [POISON_W-1:0]        fp_rt_rx_poison,
  output logic                       tt_rb_write,
  output logic [ROW_ADDR_W-1:0]      tt_rb_write_row,
  output mkc_idx_event_t             rt_oe_release,

  // LINE STATUS
  output logic [NUM_RD_TRACKERS-1:0] tt_bt_ready,
  output mkc_idx_event_t             tt_bt_done,
  output mkc_idx_event_t             tt_bt_timeout,
  output logic [NUM_RD_TRACKERS-1:0] tt_rp_timed_out,
  output logic [ROWS-1:0]            tt_rp_row_error     [NUM_RD_TRACKERS],
  output logic [POISON_W-1:0]        tt_rp_row_poison    [NUM_RD_TRACKERS][ROWS],
  input  mkc_idx_event_t             rp_tt_read_done,

  // CONTAINMENT
  input  mkc_idx_event_t             cu_rt_timeout,
  output mkc_err_event_t             tt_cu_data_err,
  output mkc_err_event_t             tt_cu_timeout_err,
  output logic [NUM_RD_TRACKERS-1:0] rt_cu_wait_vec,
  output logic [NUM_STREAMS-1:0]     tt_stream_busy
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;

  typedef enum logic [2:0] {
    LINE_IDLE   = 3'd0,
    LINE_QUEUED = 3'd1,  // allocated, request not sent
    LINE_SENT   = 3'd2,
    LINE_RETRY  = 3'd3,
    LINE_DATA   = 3'd4,  // some flits in
    LINE_DONE   = 3'd5   // every flit in
  } line_state_e;

  line_state_e          state_q        [NRD];
  line_state_e          state_d        [NRD];
  logic [NRD-1:0]       state_en;
  logic [ROWS-1:0]      rows_q         [NRD];
  logic [NRD-1:0]       timed_out_q;
  logic [NRD-1:0]       read_out_q;    // last R beat read from the buffer
  logic [NRD-1:0]       nosnoop_q;
  logic [NRD-1:0]       relaxed_q;
  mkc_stream_t          stream_q       [NRD];
  logic [ROWS-1:0]      row_error_q    [NRD];
  logic [POISON_W-1:0]  row_poison_q   [NRD][ROWS];

  logic [NRD-1:0]       alloc_vec;
  logic [NRD-1:0]       sent_vec;
  logic [NRD-1:0]       retry_vec;
  logic [NRD-1:0]       flit_vec;
  logic [NRD-1:0]       timeout_vec;
  logic [NRD-1:0]       read_done_vec;
  logic [NRD-1:0]       idle_vec;
  logic [NRD-1:0]       unsent_drop_vec;

  // FREE TAG OFFER
  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      idle_vec[t] = (state_q[t] == LINE_IDLE);
    end
  end

  logic [TAG_SEL_W-1:0] free_index;
  logic [NRD-1:0]       free_onehot;

  mkc_find_first #(
    .N(NRD)
  ) u_free_tag (
    .req_i    (idle_vec),
    .valid_o  (rt_fe_tag_free_valid),
    .onehot_o (free_onehot),
    .index_o  (free_index)
  );

  assign rt_fe_tag_free_idx = mkc_idx_t'(free_index);

  // EVENT DECODE
  function automatic logic tag_in_range(mkc_idx_t tag);
    logic [IDX_W:0] wide_tag;
    wide_tag = {1'b0, tag};
    return wide_tag < (IDX_W + 1)'(NRD);
  endfunction

  logic [TAG_SEL_W-1:0] flit_sel;
  logic [TAG_SEL_W-1:0] timeout_sel;

  assign flit_sel    = TAG_SEL_W'(fp_rt_rx_dat.tag);
  assign timeout_sel = TAG_SEL_W'(cu_rt_timeout.tag);

  logic flit_expected;
  logic flit_complete;
  logic flit_timed_out;
  logic line_error;
  logic line_poison;
  logic line_bad;
  logic timeout_accept;

  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      alloc_vec[t] = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag
                   & (fe_all_rd_alloc.tag == mkc_idx_t'(t));
      sent_vec[t] = fp_all_rd_req_sent.valid & (fp_all_rd_req_sent.tag == mkc_idx_t'(t));
      retry_vec[t] = fp_all_rx_rsp.valid & fp_all_rx_rsp.is_read
                   & (fp_all_rx_rsp.kind == FAB_RETRY) & (fp_all_rx_rsp.tag == mkc_idx_t'(t));
      flit_vec[t] = flit_expected & (fp_rt_rx_dat.tag == mkc_idx_t'(t));
      timeout_vec[t] = timeout_accept & (cu_rt_timeout.tag == mkc_idx_t'(t));
      read_done_vec[t] = rp_tt_read_done.valid & (rp_tt_read_done.tag == mkc_idx_t'(t));
    end
  end

  // ARRIVING DATA CHECK
  // A flit is taken in SENT or DATA for a row not yet received. Anything else is dropped
  // and logged.
  logic [ROWS-1:0] flit_row;
  line_state_e     flit_state;
  logic [ROWS-1:0] flit_rows;
  logic            flit_in_range;
  logic            flit_retried;

  assign flit_row       = ROWS'(1) << fp_rt_rx_dat.beat;
  assign flit_in_range  = tag_in_range(fp_rt_rx_dat.tag) & ((ROWS > 1) | ~fp_rt_rx_dat.beat);
  assign flit_state     = state_q[flit_sel];
  assign flit_rows      = rows_q[flit_sel];
  assign flit_timed_out = timed_out_q[flit_sel];

  // A retry for the same tag in the same cycle wins, since fp has already queued the resend.
  assign flit_retried  = fp_all_rx_rsp.valid & fp_all_rx_rsp.is_read
                       & (fp_all_rx_rsp.kind == FAB_RETRY) & (fp_all_rx_rsp.tag == fp_rt_rx_dat.tag);
  assign flit_expected = fp_rt_rx_dat.valid & flit_in_range & ~flit_retried
                       & ((flit_state == LINE_SENT) | (flit_state == LINE_DATA))
                       & ((flit_rows & flit_row) == '0);
  assign flit_complete = flit_expected & (&(flit_rows | flit_row));

  // LINE STATUS
  // Status and poison of the rows already in are read back from the row arrays, so the
  // last flit logs the whole line.
  always_comb begin
    line_error  = (fp_rt_rx_dat.status != FAB_OK);
    line_poison = (fp_rt_rx_poison != '0);
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (flit_rows[r]) begin
        line_error  = line_error | row_error_q[flit_sel][r];
        line_poison = line_poison | (row_poison_q[flit_sel][r] != '0);
      end
    end
  end

  assign line_bad = flit_complete & ~flit_timed_out & (line_error | line_poison);

  // The late data of a timed-out line is only counted, never written, because its
  // beats have already been answered.
  assign tt_rb_write     = flit_expected & ~flit_timed_out;
  assign tt_rb_write_row = (ROWS > 1) ? ROW_ADDR_W'({fp_rt_rx_dat.tag, fp_rt_rx_dat.beat})
                                      : ROW_ADDR_W'(fp_rt_rx_dat.tag);

  // TIMEOUT
  // A flit for the same tag in the same cycle wins over the timeout. A line not yet sent
  // masks its request in the timeout cycle, so no send races it.
  assign timeout_accept = cu_rt_timeout.valid & tag_in_range(cu_rt_timeout.tag)
                        & rt_cu_wait_vec[timeout_sel]
                        & ~(flit_expected & (fp_rt_rx_dat.tag == cu_rt_timeout.tag));

  // UNSENT DROP
  // A line that timed out before its request never sends it. It leaves the hazard chain
  // once its predecessor has left, through the release port when no last flit needs it.
  logic                 unsent_drop_found;
  logic [NRD-1:0]       unsent_drop_onehot;
  logic [TAG_SEL_W-1:0] unsent_drop_index;
  logic                 unsent_drop_take;

  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      unsent_drop_vec[t] = (state_q[t] == LINE_QUEUED) & timed_out_q[t] & ~oe_rt_blocked[t];
    end
  end

  mkc_find_first #(
    .N(NRD)
  ) u_unsent_drop (
    .req_i    (unsent_drop_vec),
    .valid_o  (unsent_drop_found),
    .onehot_o (unsent_drop_onehot),
    .index_o  (unsent_drop_index)
  );

  assign unsent_drop_take = unsent_drop_found & ~flit_complete;

  // LINE STATE
  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      state_d[t] = state_q[t];
      unique case (state_q[t])
        LINE_IDLE: begin
          if (alloc_vec[t]) state_d[t] = LINE_QUEUED;
        end
        LINE_QUEUED: begin
          if (sent_vec[t]) begin
            state_d[t] = LINE_SENT;
          end else if (unsent_drop_take & unsent_drop_onehot[t]) begin
            state_d[t] = LINE_DONE;
          end
        end
        LINE_SENT: begin
          if (retry_vec[t]) begin
            state_d[t] = LINE_RETRY;
          end else if (flit_vec[t]) begin
            state_d[t] = flit_complete ? LINE_DONE : LINE_DATA;
          end
        end
        LINE_RETRY: begin
          if (sent_vec[t]) state_d[t] = LINE_SENT;
        end
        LINE_DATA: begin
          if (flit_vec[t] & flit_complete) state_d[t] = LINE_DONE;
        end
        LINE_DONE: begin
          if (read_out_q[t] | read_done_vec[t]) state_d[t] = LINE_IDLE;
        end
        default: state_d[t] = LINE_IDLE;
      endcase
      state_en[t] = (state_d[t] != state_q[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NRD; t++) begin
        state_q[t] <= LINE_IDLE;
        rows_q[t]  <= '0;
      end
      timed_out_q <= '0;
      read_out_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < NRD; t++) begin
        if (state_en[t]) begin
          state_q[t] <= state_d[t];
        end
        if (alloc_vec[t] | flit_vec[t]) begin
          rows_q[t] <= alloc_vec[t] ? '0 : rows_q[t] | flit_row;
        end
        if (alloc_vec[t] | timeout_vec[t]) begin
          timed_out_q[t] <= timeout_vec[t];
        end
        if (alloc_vec[t] | read_done_vec[t]) begin
          read_out_q[t] <= read_done_vec[t];
        end
      end
    end
  end

  // LINE ATTRIBUTES
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NRD; t++) begin
      if (alloc_vec[t]) begin
        nosnoop_q[t] <= fe_all_rd_alloc.nosnoop;
        relaxed_q[t] <= bt_tt_relaxed[TAG_SEL_W'(fe_all_rd_alloc.burst)];
        stream_q[t]  <= fe_all_rd_alloc.stream;
      end
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (flit_vec[t] & flit_row[r]) begin
          row_error_q[t][r]  <= (fp_rt_rx_dat.status != FAB_OK);
          row_poison_q[t][r] <= fp_rt_rx_poison;
        end
      end
    end
  end

  // REQUESTS AND STATUS
  // The wait vector is built apart from the requests, which depend on the timeout it
  // qualifies.
  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      rt_fp_req_vec[t]          = (state_q[t] == LINE_QUEUED) & ~timed_out_q[t] & ~oe_rt_blocked[t]
                                & ~(cu_rt_timeout.valid & (cu_rt_timeout.tag == mkc_idx_t'(t)));
      rt_fp_req_info[t].opcode  = nosnoop_q[t] ? FAB_RD_NOSNOOP : FAB_RD_SNAPSHOT;
      rt_fp_req_info[t].relaxed = relaxed_q[t];
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NRD; t++) begin
      rt_cu_wait_vec[t] = ((state_q[t] == LINE_QUEUED) | (state_q[t] == LINE_SENT)
                        | (state_q[t] == LINE_RETRY) | (state_q[t] == LINE_DATA))
                        & ~timed_out_q[t];
      tt_bt_ready[t]    = (state_q[t] == LINE_DONE) | timed_out_q[t];
    end
  end

  assign tt_rp_timed_out  = timed_out_q;
  assign tt_rp_row_error  = row_error_q;
  assign tt_rp_row_poison = row_poison_q;

  assign tt_bt_done.valid    = flit_complete & ~flit_timed_out;
  assign tt_bt_done.tag      = fp_rt_rx_dat.tag;
  assign tt_bt_timeout.valid = timeout_accept;
  assign tt_bt_timeout.tag   = cu_rt_timeout.tag;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_busy
    logic [NRD-1:0] member;

    always_comb begin
      for (int unsigned t = 0; t < NRD; t++) begin
        member[t] = ~idle_vec[t] & (stream_q[t] == mkc_stream_t'(s));
      end
    end

    assign tt_stream_busy[s] = |member;
  end

  // RELEASE AND ERROR EVENTS
  mkc_idx_event_t release_d;
  mkc_err_event_t data_err_d;
  mkc_err_event_t timeout_err_d;

  assign release_d.valid = flit_complete | unsent_drop_take;
  assign release_d.tag   = flit_complete ? fp_rt_rx_dat.tag : mkc_idx_t'(unsent_drop_index);

  always_comb begin
    data_err_d.valid     = fp_rt_rx_dat.valid & (~flit_expected | line_bad);
    data_err_d.kind      = ~flit_expected ? ERR_PROTOCOL : line_error ? ERR_RD_DATA : ERR_RD_POISON;
    data_err_d.stream    = stream_q[flit_sel];
    data_err_d.tag_valid = 1'b1;
    data_err_d.is_read   = 1'b1;
    data_err_d.tag       = fp_rt_rx_dat.tag;

    timeout_err_d.valid     = timeout_accept;
    timeout_err_d.kind      = ERR_RD_TIMEOUT;
    timeout_err_d.stream    = stream_q[timeout_sel];
    timeout_err_d.tag_valid = 1'b1;
    timeout_err_d.is_read   = 1'b1;
    timeout_err_d.tag       = cu_rt_timeout.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_oe_release     <= '0;
      tt_cu_data_err    <= '0;
      tt_cu_timeout_err <= '0;
    end else begin
      if (release_d.valid || rt_oe_release.valid) begin
        rt_oe_release <= release_d;
      end
      if (data_err_d.valid || tt_cu_data_err.valid) begin
        tt_cu_data_err <= data_err_d;
      end
      if (timeout_err_d.valid || tt_cu_timeout_err.valid) begin
        tt_cu_timeout_err <= timeout_err_d;
      end
    end
  end

  logic unused_alloc_fields;
  assign unused_alloc_fields = ^{fe_all_rd_alloc.line_addr, fe_all_rd_alloc.last,
                                 fe_all_rd_alloc.first_row, fe_all_rd_alloc.beats_first,
                                 fe_all_rd_alloc.beats_second, fp_all_rd_req_sent.resend,
                                 fp_all_rx_rsp.status, fp_all_rx_rsp.slice, free_onehot};

endmodule
