// Write burst table with per-ID ordering of the AXI write responses.
module mkc_wt_burst_table
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_BURSTS  = 64,
  parameter int unsigned NUM_STREAMS = 32
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // AXI WRITE RESPONSE
  output logic                   axi_bvalid,
  input  logic                   axi_bready,
  output logic [ID_W-1:0]        axi_bid,
  output logic [1:0]             axi_bresp,

  // FRONT END
  output logic                   free_valid,
  output mkc_idx_t               free_idx,
  input  logic                   alloc_valid,
  input  mkc_idx_t               alloc_burst,
  input  mkc_axi_id_t            alloc_id,
  input  mkc_stream_t            alloc_stream,
  input  logic                   alloc_err,
  input  logic                   alloc_b_late,   // sampled by fe at the AW handshake
  input  logic                   op_valid,
  input  mkc_idx_t               op_burst,
  input  logic                   op_has_tag,
  input  logic                   op_last,
  input  logic                   wlast_valid,
  input  mkc_idx_t               wlast_burst,

  // LINE RETIRE
  input  logic                   ack_valid,
  input  logic                   ack_commit,
  input  mkc_idx_t               ack_burst,
  input  logic                   drop_valid,
  input  mkc_idx_t               drop_burst,
  input  logic                   drop_answered,  // the line was answered at its timeout
  input  logic                   answer_valid,   // a line timed out before its request
  input  mkc_idx_t               answer_burst,

  output logic [NUM_STREAMS-1:0] stream_busy
);

  localparam int unsigned COUNT_W = $clog2(NUM_BURSTS + 1);
  localparam int unsigned INDEX_W = (NUM_BURSTS > 1) ? $clog2(NUM_BURSTS) : 1;

  typedef logic [COUNT_W-1:0] line_count_t;

  // BURST ENTRY
  typedef struct packed {
    logic        busy;
    logic        late;        // B after every line has retired
    logic        err;         // err at accept or a line without a tag
    logic        line_fail;   // a line retired by abort
    logic        split_done;
    logic        wlast_seen;
    logic        b_sent;
    logic        b_done;      // B taken at the port
    logic        tail;        // youngest burst of its ID still owing B
    logic        waiting;     // older burst of the same ID still owes B
    line_count_t lines;       // tagged lines not yet retired
    line_count_t owed;        // tagged lines without an outcome for the late B
  } burst_ctrl_t;

  burst_ctrl_t ctrl_q [NUM_BURSTS];
  burst_ctrl_t ctrl_d [NUM_BURSTS];
  mkc_axi_id_t id_q [NUM_BURSTS];
  mkc_stream_t stream_q [NUM_BURSTS];
  mkc_idx_t    pred_q [NUM_BURSTS];

  logic [NUM_BURSTS-1:0] busy_vec;
  logic [NUM_BURSTS-1:0] id_match;
  logic [NUM_BURSTS-1:0] eligible;
  logic [NUM_BURSTS-1:0] grant;
  logic [NUM_BURSTS-1:0] push_vec;
  logic                  grant_valid;
  logic [INDEX_W-1:0]    grant_index;
  logic                  push;
  mkc_idx_t              push_idx;
  logic                  pred_found;
  mkc_idx_t              pred_idx;
  logic                  late_sampled;
  logic                  b_in_ready;
  logic                  b_taken;
  mkc_idx_t              b_taken_burst;
  mkc_axi_id_t           b_id;
  logic                  b_error;
  logic [1:0]            b_resp;
  logic                  free_found;
  logic [INDEX_W-1:0]    free_index;
  logic [NUM_BURSTS-1:0] unused_free_onehot;

  // FREE ENTRY OFFER
  mkc_find_first #(
    .N(NUM_BURSTS)
  ) u_free (
    .req_i    (~busy_vec),
    .valid_o  (free_found),
    .onehot_o (unused_free_onehot),
    .index_o  (free_index)
  );

  assign free_valid = free_found;
  assign free_idx   = mkc_idx_t'(free_index);

  // MODE AT ACCEPTANCE
  assign late_sampled = alloc_b_late;

  // ID CAM
  // Entries whose B goes out this cycle are ignored, so a new burst never waits on them.
  for (genvar b = 0; b < NUM_BURSTS; b++) begin : g_match
    assign id_match[b] = ctrl_q[b].busy & ctrl_q[b].tail & ~ctrl_q[b].b_sent & ~push_vec[b] &
                         (id_q[b] == alloc_id);
  end

  always_comb begin
    pred_idx = '0;
    for (int unsigned b = 0; b < NUM_BURSTS; b++) begin
      if (id_match[b]) begin
        pred_idx |= mkc_idx_t'(b);
      end
    end
  end

  assign pred_found = |id_match;

  // ENTRIES
  for (genvar b = 0; b < NUM_BURSTS; b++) begin : g_entry
    localparam mkc_idx_t INDEX = mkc_idx_t'(b);

    logic        alloc_hit;
    logic        op_hit;
    logic        op_tagged;
    logic        wlast_hit;
    logic        ack_hit;
    logic        drop_hit;
    logic        answer_hit;
    logic        taken_hit;
    logic        drop_owed;
    logic        release_hit;
    logic        free_hit;
    line_count_t lines_plus;
    line_count_t owed_plus;
    burst_ctrl_t base;

    assign alloc_hit   = alloc_valid & (alloc_burst == INDEX);
    assign op_hit      = op_valid & (op_burst == INDEX);
    assign wlast_hit   = wlast_valid & (wlast_burst == INDEX);
    assign ack_hit     = ack_valid & (ack_burst == INDEX);
    assign drop_hit    = drop_valid & (drop_burst == INDEX);
    assign answer_hit  = answer_valid & (answer_burst == INDEX);
    assign taken_hit   = b_taken & (b_taken_burst == INDEX);
    assign drop_owed   = drop_hit & ~drop_answered;
    assign release_hit = ctrl_q[b].waiting & push & (pred_q[b] == push_idx);
    assign free_hit    = ctrl_q[b].busy & ctrl_q[b].b_done & (ctrl_q[b].lines == '0);
    assign op_tagged   = op_hit & op_has_tag;
    assign lines_plus  = base.lines + line_count_t'(op_tagged);
    assign owed_plus   = base.owed + line_count_t'(op_tagged);

    always_comb begin
      if (alloc_hit) begin
        base.busy       = 1'b1;
        base.late       = late_sampled;
        base.err        = alloc_err;
        base.line_fail  = 1'b0;
        base.split_done = 1'b0;
        base.wlast_seen = 1'b0;
        base.b_sent     = 1'b0;
        base.b_done     = 1'b0;
        base.tail       = 1'b1;
        base.waiting    = pred_found;
        base.lines      = '0;
        base.owed       = '0;
      end else begin
        base = ctrl_q[b];
      end

      ctrl_d[b]            = base;
      ctrl_d[b].busy       = base.busy & ~free_hit;
      ctrl_d[b].err        = base.err | (op_hit & ~op_has_tag);
      ctrl_d[b].line_fail  = base.line_fail | (ack_hit & ~ack_commit) | drop_hit | answer_hit;
      ctrl_d[b].split_done = base.split_done | (op_hit & op_last);
      ctrl_d[b].wlast_seen = base.wlast_seen | wlast_hit;
      ctrl_d[b].b_sent     = base.b_sent | push_vec[b];
      ctrl_d[b].b_done     = base.b_done | taken_hit;
      ctrl_d[b].tail       = base.tail & ~(alloc_valid & id_match[b]);
      ctrl_d[b].waiting    = base.waiting & ~release_hit;
      ctrl_d[b].lines      = lines_plus - line_count_t'(ack_hit) - line_count_t'(drop_hit);
      ctrl_d[b].owed       = owed_plus - line_count_t'(ack_hit) - line_count_t'(drop_owed)
                             - line_count_t'(answer_hit);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_q[b] <= '0;
      end else begin
        ctrl_q[b] <= ctrl_d[b];
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        id_q[b]     <= alloc_id;
        stream_q[b] <= alloc_stream;
        pred_q[b]   <= pred_idx;
      end
    end

    assign busy_vec[b] = ctrl_q[b].busy;
    assign eligible[b] = ctrl_q[b].busy & ~ctrl_q[b].b_sent & ~ctrl_q[b].waiting &
                         ctrl_q[b].split_done & ctrl_q[b].wlast_seen &
                         (~ctrl_q[b].late | (ctrl_q[b].owed == '0));
  end

  // B SELECTION
  mkc_rr_arbiter #(
    .N(NUM_BURSTS)
  ) u_b_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (eligible),
    .take_i  (b_in_ready),
    .valid_o (grant_valid),
    .grant_o (grant),
    .index_o (grant_index)
  );

  assign push     = grant_valid & b_in_ready;
  assign push_vec = push ? grant : '0;
  assign push_idx = mkc_idx_t'(grant_index);

  always_comb begin
    b_id    = '0;
    b_error = 1'b0;
    for (int unsigned b = 0; b < NUM_BURSTS; b++) begin
      if (grant[b]) begin
        b_id |= id_q[b];
        b_error |= ctrl_q[b].err | (ctrl_q[b].late & ctrl_q[b].line_fail);
      end
    end
  end

  assign b_resp = b_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // B OUTPUT
  // The entry stays busy until its B is taken at the port, so the stream is not idle while
  // the B waits in the skid buffer.
  mkc_skid_buffer #(
    .WIDTH($bits(mkc_idx_t) + ID_W + 2)
  ) u_b_output (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (grant_valid),
    .in_ready  (b_in_ready),
    .in_data   ({push_idx, b_id, b_resp}),
    .out_valid (axi_bvalid),
    .out_ready (axi_bready),
    .out_data  ({b_taken_burst, axi_bid, axi_bresp})
  );

  assign b_taken = axi_bvalid & axi_bready;

  // STREAM BUSY
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_busy
    logic [NUM_BURSTS-1:0] member;

    for (genvar b = 0; b < NUM_BURSTS; b++) begin : g_member
      assign member[b] = ctrl_q[b].busy & (stream_q[b] == mkc_stream_t'(s));
    end

    assign stream_busy[s] = |member;
  end

endmodule
