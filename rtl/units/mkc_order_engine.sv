// Ordering engine: write age matrix, commit selection, read fences and the same-line hazard CAM.
module mkc_order_engine
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // ALLOCATION
  input  mkc_burst_alloc_t          fe_all_wburst_alloc,
  input  mkc_wr_alloc_t             fe_all_wr_alloc,
  input  mkc_burst_alloc_t          fe_all_rburst_alloc,
  input  mkc_rd_alloc_t             fe_all_rd_alloc,
  output mkc_burst_release_t        oe_fe_rburst_release,

  // WRITE STATE
  input  logic [NUM_WR_TRACKERS-1:0] wt_oe_cmp_ok_vec,
  input  logic [NUM_WR_TRACKERS-1:0] wt_oe_abort_ack_vec,
  input  mkc_idx_event_t            wt_oe_drop_retire,
  input  mkc_idx_event_t            rt_oe_release,

  // COMMIT
  input  logic                      fp_oe_ack_credit_ok,
  output mkc_ack_t                  oe_all_ack_q,

  // HAZARDS
  output logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  output logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,

  // CONTAINMENT
  input  logic [NUM_STREAMS-1:0]    cu_oe_hold,
  input  mkc_abort_t                cu_all_abort,
  output logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,
  output logic [NUM_STREAMS-1:0]    oe_cu_stream_busy,

  // TRACKER ATTRIBUTES
  output mkc_line_addr_t            oe_all_wr_line_addr [NUM_WR_TRACKERS],
  output mkc_line_addr_t            oe_all_rd_line_addr [NUM_RD_TRACKERS],
  output mkc_stream_t               oe_all_wr_stream [NUM_WR_TRACKERS],
  output mkc_stream_t               oe_all_rd_stream [NUM_RD_TRACKERS]
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;

  logic           wr_alloc_valid;
  logic           rd_alloc_valid;
  logic [NW-1:0]  wr_alloc_onehot;
  logic [NR-1:0]  rd_alloc_onehot;
  logic [NW-1:0]  drop_onehot;
  logic [NR-1:0]  rd_release_onehot;
  logic [NW-1:0]  wr_retire;
  logic [NW-1:0]  wr_live_q;
  logic [NR-1:0]  rd_live_q;
  logic [NW-1:0]  wr_relaxed_q;
  mkc_line_addr_t wr_line_addr_q [NW];
  mkc_stream_t    wr_stream_q [NW];
  mkc_line_addr_t rd_line_addr_q [NR];
  mkc_stream_t    rd_stream_q [NR];
  logic [NW-1:0]  older_pending;
  logic [NW-1:0]  pick_onehot;
  logic [NW-1:0]  picked_q;
  mkc_idx_event_t ack_retire;
  logic [NW-1:0]  broadcast_onehot;
  logic [NW-1:0]  wr_dead_set;
  logic [NW-1:0]  wr_dead_q;
  logic [NW-1:0]  wr_dead;

  assign wr_alloc_valid    = fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag;
  assign rd_alloc_valid    = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag;
  assign wr_alloc_onehot   = wr_alloc_valid ? (NW'(1) << fe_all_wr_alloc.tag) : '0;
  assign rd_alloc_onehot   = rd_alloc_valid ? (NR'(1) << fe_all_rd_alloc.tag) : '0;
  assign drop_onehot       = wt_oe_drop_retire.valid ? (NW'(1) << wt_oe_drop_retire.tag) : '0;
  assign rd_release_onehot = rt_oe_release.valid ? (NR'(1) << rt_oe_release.tag) : '0;

  // A write retires on its registered acknowledge or on a drop.
  assign wr_retire        = picked_q | drop_onehot;
  assign ack_retire.valid = oe_all_ack_q.valid;
  assign ack_retire.tag   = oe_all_ack_q.tag;

  // DEAD WRITES
  // A write is dead from the broadcast that aborts it or that carries its own failure until
  // its tag retires. A fence taken in the broadcast cycle already leaves it out.
  assign broadcast_onehot = cu_all_abort.valid ? (NW'(1) << cu_all_abort.tag) : '0;
  assign wr_dead_set      = (oe_wt_abort_vec | broadcast_onehot) & wr_live_q;
  assign wr_dead          = wr_dead_q | wr_dead_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_dead_q <= '0;
    end else begin
      wr_dead_q <= wr_dead & ~wr_retire;
    end
  end

  // Fields that order nothing here, kept apart to keep lint quiet.
  logic unused_fields;

  assign unused_fields = ^{fe_all_wburst_alloc.burst, fe_all_wburst_alloc.id,
                           fe_all_wburst_alloc.relaxed,
                           fe_all_wburst_alloc.nosnoop, fe_all_wburst_alloc.err,
                           fe_all_wburst_alloc.b_late, fe_all_wburst_alloc.aw_ahead,
                           fe_all_wr_alloc.nosnoop, fe_all_wr_alloc.burst,
                           fe_all_rburst_alloc.nosnoop, fe_all_rburst_alloc.b_late,
                           fe_all_rd_alloc.nosnoop, fe_all_rd_alloc.burst, fe_all_rd_alloc.last,
                           fe_all_rd_alloc.first_row, fe_all_rd_alloc.beats_first,
                           fe_all_rd_alloc.beats_second};

  // TRACKER ATTRIBUTES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_live_q <= '0;
      rd_live_q <= '0;
    end else begin
      wr_live_q <= (wr_live_q & ~wr_retire) | wr_alloc_onehot;
      rd_live_q <= (rd_live_q & ~rd_release_onehot) | rd_alloc_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NW; i++) begin
      if (wr_alloc_onehot[i]) begin
        wr_line_addr_q[i] <= fe_all_wr_alloc.line_addr;
        wr_stream_q[i]    <= fe_all_wr_alloc.stream;
        wr_relaxed_q[i]   <= fe_all_wr_alloc.relaxed;
      end
    end
    for (int unsigned i = 0; i < NR; i++) begin
      if (rd_alloc_onehot[i]) begin
        rd_line_addr_q[i] <= fe_all_rd_alloc.line_addr;
        rd_stream_q[i]    <= fe_all_rd_alloc.stream;
      end
    end
  end

  assign oe_all_wr_line_addr = wr_line_addr_q;
  assign oe_all_wr_stream    = wr_stream_q;
  assign oe_all_rd_line_addr = rd_line_addr_q;
  assign oe_all_rd_stream    = rd_stream_q;

  // AGE MATRIX
  mkc_oe_age_matrix #(
    .NUM_WR_TRACKERS(NW)
  ) u_age_matrix (
    .clk           (clk),
    .alloc_valid   (wr_alloc_valid),
    .alloc_tag     (fe_all_wr_alloc.tag),
    .alloc_stream  (fe_all_wr_alloc.stream),
    .wr_stream_q   (wr_stream_q),
    .wr_live_q     (wr_live_q),
    .picked_q      (picked_q),
    .pick_onehot   (pick_onehot),
    .drop_onehot   (drop_onehot),
    .dead_q        (wr_dead_q),
    .abort_valid   (cu_all_abort.valid),
    .abort_tag     (cu_all_abort.tag),
    .abort_vec     (oe_wt_abort_vec),
    .older_pending (older_pending)
  );

  // COMMIT SELECTION
  mkc_oe_commit_select #(
    .NUM_WR_TRACKERS (NW),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_commit_select (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_stream_q   (wr_stream_q),
    .wr_live_q     (wr_live_q),
    .wr_relaxed_q  (wr_relaxed_q),
    .older_pending (older_pending),
    .cmp_ok_vec    (wt_oe_cmp_ok_vec),
    .abort_ack_vec (wt_oe_abort_ack_vec),
    .hold          (cu_oe_hold),
    .credit_ok     (fp_oe_ack_credit_ok),
    .pick_onehot   (pick_onehot),
    .picked_q      (picked_q),
    .ack_q         (oe_all_ack_q)
  );

  // READ FENCES
  mkc_oe_fence #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_fence (
    .clk           (clk),
    .rst_n         (rst_n),
    .wburst_accept  (fe_all_wburst_alloc.valid),
    .wburst_accept_stream (fe_all_wburst_alloc.stream),
    .wburst_split   (fe_all_wr_alloc.valid & fe_all_wr_alloc.last),
    .wburst_split_stream (fe_all_wr_alloc.stream),
    .rburst_valid   (fe_all_rburst_alloc.valid),
    .rburst_burst   (fe_all_rburst_alloc.burst),
    .rburst_id      (fe_all_rburst_alloc.id),
    .rburst_stream  (fe_all_rburst_alloc.stream),
    .rburst_relaxed (fe_all_rburst_alloc.relaxed),
    .rburst_err     (fe_all_rburst_alloc.err),
    .rburst_aw_ahead (fe_all_rburst_alloc.aw_ahead),
    .wr_stream_q   (wr_stream_q),
    .wr_live_q     (wr_live_q),
    .wr_picked_q   (picked_q),
    .wr_retire     (wr_retire),
    .wr_dead       (wr_dead),
    .cmp_ok_vec    (wt_oe_cmp_ok_vec),
    .hold          (cu_oe_hold),
    .abort_valid   (cu_all_abort.valid),
    .abort_stream  (cu_all_abort.stream),
    .stream_busy_q (oe_cu_stream_busy),
    .release_q     (oe_fe_rburst_release)
  );

  // HAZARD CAM
  mkc_oe_hazard_cam #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR)
  ) u_hazard_cam (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_alloc_valid (wr_alloc_valid),
    .wr_alloc_tag   (fe_all_wr_alloc.tag),
    .wr_alloc_line  (fe_all_wr_alloc.line_addr),
    .rd_alloc_valid (rd_alloc_valid),
    .rd_alloc_tag   (fe_all_rd_alloc.tag),
    .rd_alloc_line  (fe_all_rd_alloc.line_addr),
    .wr_line_addr_q (wr_line_addr_q),
    .rd_line_addr_q (rd_line_addr_q),
    .wr_live_q      (wr_live_q),
    .rd_live_q      (rd_live_q),
    .wr_retire      (ack_retire),
    .wr_drop        (wt_oe_drop_retire),
    .rd_release     (rt_oe_release),
    .wr_leave       (wr_retire),
    .rd_leave       (rd_release_onehot),
    .wr_blocked_q   (oe_wt_blocked),
    .rd_blocked_q   (oe_rt_blocked)
  );

endmodule
