// AXI4 slave front end: skid buffers, burst splitters, line assembly and the write buffer.
module mkc_axi_frontend
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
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
  /* verilator lint_off UNUSEDSIGNAL */  // W beats are counted from AWLEN, the checker compares WLAST
  input  logic                  axi_wlast,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [POISON_W-1:0]   axi_wuser,

  // AXI READ ADDRESS
  input  logic                  axi_arvalid,
  output logic                  axi_arready,
  input  logic [ID_W-1:0]       axi_arid,
  input  logic [ADDR_W-1:0]     axi_araddr,
  input  logic [LEN_W-1:0]      axi_arlen,
  input  logic [2:0]            axi_arsize,
  input  logic [1:0]            axi_arburst,
  input  logic [AXUSER_W-1:0]   axi_aruser,

  // STREAM STATE, B MODE AND ABORT
  input  mkc_stream_state_e     cu_all_stream_state [NUM_STREAMS],
  input  logic [NUM_STREAMS-1:0] rg_fe_b_late,
  input  mkc_abort_t            cu_all_abort,

  // WRITE BURSTS AND LINES
  input  logic                  wt_fe_burst_free_valid,
  input  mkc_idx_t              wt_fe_burst_free_idx,
  input  logic                  wt_fe_tag_free_valid,
  input  mkc_idx_t              wt_fe_tag_free_idx,
  output mkc_burst_alloc_t      fe_all_wburst_alloc,
  output mkc_wr_alloc_t         fe_all_wr_alloc,
  output mkc_wline_t            fe_wt_wline,

  // READ BURSTS AND LINES
  input  logic                  rt_fe_burst_free_valid,
  input  mkc_idx_t              rt_fe_burst_free_idx,
  input  logic                  rt_fe_tag_free_valid,
  input  mkc_idx_t              rt_fe_tag_free_idx,
  output mkc_burst_alloc_t      fe_all_rburst_alloc,
  input  mkc_burst_release_t    oe_fe_rburst_release,
  output mkc_rd_alloc_t         fe_all_rd_alloc,

  // WRITE BUFFER READ PORT
  input  logic                  fp_fe_wbuf_rd_valid,
  input  mkc_idx_t              fp_fe_wbuf_rd_tag,
  input  logic                  fp_fe_wbuf_rd_beat,
  output logic                  fe_fp_wbuf_valid_q,
  output logic [DATA_WIDTH-1:0] fe_fp_wbuf_data_q,
  output logic [STRB_W-1:0]     fe_fp_wbuf_mask_q,
  output logic [POISON_W-1:0]   fe_fp_wbuf_poison_q,
  output logic [POISON_W-1:0]   fe_fp_wbuf_ded_q,

  // STATUS
  output mkc_err_event_t        fe_cu_err [FE_ERR_PORTS],
  output logic [NUM_STREAMS-1:0] fe_cu_stream_busy
);

  import mkc_fe_pkg::*;

  localparam logic [2:0] LANE_BITS = 3'($clog2(STRB_W));
  localparam int unsigned AWQ_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 2);
  localparam int unsigned RBURST_W = $clog2(NUM_RD_TRACKERS);
  localparam int unsigned RELQ_W = $clog2(NUM_RD_TRACKERS + 1);

  logic [NUM_STREAMS-1:0] wr_stream_live;
  logic [NUM_STREAMS-1:0] rd_stream_live;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_W-1:0]     strb;
    logic [POISON_W-1:0]   poison;
  } w_beat_t;

  typedef struct packed {
    mkc_idx_t burst;
    logic     err;
  } release_t;

  function automatic logic stream_normal(mkc_stream_t stream,
                                         mkc_stream_state_e state[NUM_STREAMS]);
    logic normal;
    normal = 1'b0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (stream == STREAM_W'(s)) begin
        normal = (state[s] == STREAM_NORMAL);
      end
    end
    return normal;
  endfunction

  function automatic logic stream_late(mkc_stream_t stream, logic [NUM_STREAMS-1:0] late);
    logic result;
    result = 1'b0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (stream == STREAM_W'(s)) begin
        result = late[s];
      end
    end
    return result;
  endfunction

  // SKID BUFFERS
  mkc_fe_axi_addr_t aw_in;
  mkc_fe_axi_addr_t aw_out;
  logic             aw_valid;
  logic             aw_take;
  w_beat_t          w_in;
  w_beat_t          w_out;
  logic             w_valid;
  logic             w_take;
  mkc_fe_axi_addr_t ar_in;
  mkc_fe_axi_addr_t ar_out;
  logic             ar_valid;
  logic             ar_take;

  // The stream state and the B mode are sampled in the handshake cycle and travel with the
  // request, so a register write while it waits in the skid buffer does not change it.
  mkc_stream_t aw_in_stream;
  mkc_stream_t ar_in_stream;

  assign aw_in_stream = axi_awuser[AXUSER_STREAM_LSB+:STREAM_W];
  assign ar_in_stream = axi_aruser[AXUSER_STREAM_LSB+:STREAM_W];

  assign aw_in = '{id: axi_awid, addr: axi_awaddr, len: axi_awlen, size: axi_awsize,
                   burst: axi_awburst, user: axi_awuser,
                   err: ~stream_normal(aw_in_stream, cu_all_stream_state),
                   b_late: stream_late(aw_in_stream, rg_fe_b_late)};
  assign w_in  = '{data: axi_wdata, strb: axi_wstrb, poison: axi_wuser};
  assign ar_in = '{id: axi_arid, addr: axi_araddr, len: axi_arlen, size: axi_arsize,
                   burst: axi_arburst, user: axi_aruser,
                   err: ~stream_normal(ar_in_stream, cu_all_stream_state), b_late: 1'b0};

  mkc_skid_buffer #(
    .WIDTH($bits(mkc_fe_axi_addr_t))
  ) u_aw_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (axi_awvalid),
    .in_ready  (axi_awready),
    .in_data   (aw_in),
    .out_valid (aw_valid),
    .out_ready (aw_take),
    .out_data  (aw_out)
  );

  mkc_skid_buffer #(
    .WIDTH($bits(w_beat_t))
  ) u_w_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (axi_wvalid),
    .in_ready  (axi_wready),
    .in_data   (w_in),
    .out_valid (w_valid),
    .out_ready (w_take),
    .out_data  (w_out)
  );

  mkc_skid_buffer #(
    .WIDTH($bits(mkc_fe_axi_addr_t))
  ) u_ar_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (axi_arvalid),
    .in_ready  (axi_arready),
    .in_data   (ar_in),
    .out_valid (ar_valid),
    .out_ready (ar_take),
    .out_data  (ar_out)
  );

  // SKID BUFFER MARKS
  // An abort of its stream while a request waits in its skid buffer marks it, and it is then
  // passed on with err set, which has the effect of a mark on every op.
  logic        aw_marked;
  logic        ar_marked;
  mkc_stream_t aw_held_stream [2];
  mkc_stream_t ar_held_stream [2];

  mkc_fe_input_marks u_aw_marks (
    .clk          (clk),
    .rst_n        (rst_n),
    .cu_all_abort (cu_all_abort),
    .in_handshake (axi_awvalid & axi_awready),
    .in_stream    (aw_in_stream),
    .out_take     (aw_take),
    .out_marked   (aw_marked),
    .held_stream  (aw_held_stream)
  );

  mkc_fe_input_marks u_ar_marks (
    .clk          (clk),
    .rst_n        (rst_n),
    .cu_all_abort (cu_all_abort),
    .in_handshake (axi_arvalid & axi_arready),
    .in_stream    (ar_in_stream),
    .out_take     (ar_take),
    .out_marked   (ar_marked),
    .held_stream  (ar_held_stream)
  );

  // WRITE BURST ACCEPT
  mkc_stream_t   aw_stream;
  logic          aw_in_range;
  logic          aw_err;
  logic          awq_ready;
  mkc_fe_burst_t aw_burst;

  assign aw_stream   = aw_out.user[AXUSER_STREAM_LSB+:STREAM_W];
  assign aw_in_range = 32'(aw_stream) < NUM_STREAMS;
  assign aw_err      = aw_out.err | aw_marked;
  assign aw_take     = aw_valid & wt_fe_burst_free_valid & awq_ready;
  assign aw_burst    = mkc_fe_decode(aw_out.addr, aw_out.len, aw_out.size, aw_out.burst, aw_out.user,
                               LANE_BITS, wt_fe_burst_free_idx, aw_err);

  always_comb begin
    fe_all_wburst_alloc         = '0;
    fe_all_wburst_alloc.valid   = aw_take;
    fe_all_wburst_alloc.burst   = wt_fe_burst_free_idx;
    fe_all_wburst_alloc.id      = aw_out.id;
    fe_all_wburst_alloc.stream  = aw_stream;
    fe_all_wburst_alloc.relaxed = aw_out.user[AXUSER_RO_BIT];
    fe_all_wburst_alloc.nosnoop = aw_out.user[AXUSER_NS_BIT];
    fe_all_wburst_alloc.err     = aw_err;
    fe_all_wburst_alloc.b_late  = aw_out.b_late;
  end

  // WRITE SPLITTER
  logic          awq_valid;
  logic          awq_pop;
  mkc_fe_burst_t awq_head;
  logic          wsplit_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // a write op has no use for its second-row count
  mkc_fe_op_t    wsplit_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          wsplit_marked;
  logic          wsplit_tagged;
  logic          wr_issue;
  logic          wq_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue level is not needed
  logic [$clog2(AWQ_DEPTH + 1)-1:0] awq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  mkc_fifo #(
    .WIDTH ($bits(mkc_fe_burst_t)),
    .DEPTH (AWQ_DEPTH)
  ) u_aw_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (aw_take),
    .in_ready  (awq_ready),
    .in_data   (aw_burst),
    .out_valid (awq_valid),
    .out_ready (awq_pop),
    .out_data  (awq_head),
    .level     (awq_level)
  );

  mkc_fe_splitter #(
    .DATA_WIDTH(DATA_WIDTH)
  ) u_wr_splitter (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (awq_valid),
    .head       (awq_head),
    .head_pop   (awq_pop),
    .op_valid_q (wsplit_valid),
    .op_q       (wsplit_op),
    .op_take    (wr_issue)
  );

  mkc_fe_marks #(
    .NUM_BURSTS  (NUM_WR_TRACKERS),
    .NUM_STREAMS (NUM_STREAMS)
  ) u_wr_marks (
    .clk          (clk),
    .rst_n        (rst_n),
    .cu_all_abort (cu_all_abort),
    .alloc_valid  (aw_take),
    .alloc_burst  (wt_fe_burst_free_idx),
    .alloc_stream (aw_stream),
    .alloc_err    (aw_err),
    .done_valid   (wr_issue & wsplit_op.last),
    .done_burst   (wsplit_op.burst),
    .query_burst  (wsplit_op.burst),
    .query_stream (wsplit_op.stream),
    .query_marked (wsplit_marked),
    .stream_live  (wr_stream_live)
  );

  // WRITE OP ISSUE
  // A marked op needs no tag and leaves even while wt offers none.
  assign wsplit_tagged = ~wsplit_op.err & ~wsplit_marked;
  assign wr_issue      = wsplit_valid & wq_ready & (~wsplit_tagged | wt_fe_tag_free_valid);

  always_comb begin
    fe_all_wr_alloc           = '0;
    fe_all_wr_alloc.valid     = wr_issue;
    fe_all_wr_alloc.has_tag   = wsplit_tagged;
    fe_all_wr_alloc.tag       = wsplit_tagged ? wt_fe_tag_free_idx : '0;
    fe_all_wr_alloc.line_addr = wsplit_op.line;
    fe_all_wr_alloc.stream    = wsplit_op.stream;
    fe_all_wr_alloc.relaxed   = wsplit_op.relaxed;
    fe_all_wr_alloc.nosnoop   = wsplit_op.nosnoop;
    fe_all_wr_alloc.burst     = wsplit_op.burst;
    fe_all_wr_alloc.last      = wsplit_op.last;
  end

  // W LINE QUEUE
  mkc_fe_wop_t wq_in;
  mkc_fe_wop_t wq_head;
  logic        wq_valid;
  logic        wq_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue level is not needed
  logic [$clog2(WQ_DEPTH + 1)-1:0] wq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wq_in             = '0;
    wq_in.has_tag     = wsplit_tagged;
    wq_in.tag         = fe_all_wr_alloc.tag;
    wq_in.burst       = wsplit_op.burst;
    wq_in.stream      = wsplit_op.stream;
    wq_in.first_row   = wsplit_op.first_row;
    wq_in.beats_first = wsplit_op.beats_first;
    wq_in.beats       = wsplit_op.beats;
    wq_in.last        = wsplit_op.last;
  end

  mkc_fifo #(
    .WIDTH ($bits(mkc_fe_wop_t)),
    .DEPTH (WQ_DEPTH)
  ) u_w_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (wr_issue),
    .in_ready  (wq_ready),
    .in_data   (wq_in),
    .out_valid (wq_valid),
    .out_ready (wq_pop),
    .out_data  (wq_head),
    .level     (wq_level)
  );

  // LINE ASSEMBLY AND WRITE BUFFER
  logic                  row_write;
  mkc_idx_t              row_tag;
  logic                  row_index;
  logic [DATA_WIDTH-1:0] row_data;
  logic                  line_write;
  logic [LINE_BYTES-1:0] line_mask;
  logic [CHUNKS-1:0]     line_poison;
  mkc_stream_t           line_stream;

  mkc_fe_line_assembly #(
    .DATA_WIDTH(DATA_WIDTH)
  ) u_line_assembly (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (w_valid),
    .beat_ready   (w_take),
    .beat_data    (w_out.data),
    .beat_strb    (w_out.strb),
    .beat_poison  (w_out.poison),
    .wop_valid    (wq_valid),
    .wop          (wq_head),
    .wop_pop      (wq_pop),
    .row_write    (row_write),
    .row_tag      (row_tag),
    .row_index    (row_index),
    .row_data     (row_data),
    .line_write   (line_write),
    .line_mask    (line_mask),
    .line_poison  (line_poison),
    .line_stream  (line_stream),
    .fe_wt_wline  (fe_wt_wline),
    .poison_event (fe_cu_err[1])
  );

  mkc_fe_wbuf #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS)
  ) u_wbuf (
    .clk                 (clk),
    .rst_n               (rst_n),
    .row_write           (row_write),
    .row_tag             (row_tag),
    .row_index           (row_index),
    .row_data            (row_data),
    .line_write          (line_write),
    .line_tag            (fe_wt_wline.tag),
    .line_mask           (line_mask),
    .line_poison         (line_poison),
    .line_stream         (line_stream),
    .fp_fe_wbuf_rd_valid (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag   (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat  (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_valid_q  (fe_fp_wbuf_valid_q),
    .fe_fp_wbuf_data_q   (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q   (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q    (fe_fp_wbuf_ded_q),
    .sec_event_q         (fe_cu_err[0])
  );

  // AW AHEAD OF AR
  // The ordering engine counts the write bursts of each stream for the read fences when they
  // leave the AW skid buffer. Each AR in its own skid buffer keeps the number of AWs handshaken
  // before it, or in the same cycle, that are still held. When the AR leaves, those are the
  // oldest AWs held after this cycle, and the ones of its stream are passed on with the burst
  // so that the fence count includes them.
  localparam int unsigned SKID_ENTRIES = 2;
  localparam int unsigned SKID_COUNT_W = AW_AHEAD_W;

  typedef logic [SKID_COUNT_W-1:0] skid_count_t;

  logic        aw_handshake;
  logic        ar_handshake;
  skid_count_t aw_held_q;                      // AWs in the AW skid buffer
  skid_count_t aw_held_d;
  skid_count_t ar_held_q;                      // ARs in the AR skid buffer
  skid_count_t ar_slot;
  skid_count_t ar_ahead_q [SKID_ENTRIES];      // older AWs still held, per AR, output first
  skid_count_t ar_ahead_aged [SKID_ENTRIES];
  skid_count_t ar_ahead_d [SKID_ENTRIES];

  assign aw_handshake = axi_awvalid & axi_awready;
  assign ar_handshake = axi_arvalid & axi_arready;
  assign aw_held_d    = aw_held_q + skid_count_t'(aw_handshake) - skid_count_t'(aw_take);
  assign ar_slot      = ar_held_q - skid_count_t'(ar_take);

  // An AW that leaves is the oldest one held, so it counts against every waiting AR.
  always_comb begin
    for (int unsigned k = 0; k < SKID_ENTRIES; k++) begin
      ar_ahead_aged[k] = ar_ahead_q[k] - skid_count_t'(aw_take && (ar_ahead_q[k] != '0));
    end
    ar_ahead_d[0] = ar_take ? ar_ahead_aged[1] : ar_ahead_aged[0];
    ar_ahead_d[1] = ar_ahead_aged[1];
    if (ar_handshake) begin
      ar_ahead_d[ar_slot[0]] = aw_held_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= '0;
      ar_held_q <= '0;
      for (int unsigned k = 0; k < SKID_ENTRIES; k++) begin
        ar_ahead_q[k] <= '0;
      end
    end else begin
      if (aw_handshake | aw_take) begin
        aw_held_q <= aw_held_d;
      end
      if (ar_handshake | ar_take) begin
        ar_held_q <= ar_slot + skid_count_t'(ar_handshake);
      end
      if (ar_handshake | ar_take | aw_take) begin
        for (int unsigned k = 0; k < SKID_ENTRIES; k++) begin
          ar_ahead_q[k] <= ar_ahead_d[k];
        end
      end
    end
  end

  // READ BURST ACCEPT
  // An AR with a bad stream waits while an AW with a bad stream is pending,
  // because both would log on the one range error port.
  mkc_stream_t   ar_stream;
  logic          ar_in_range;
  logic          ar_err;
  mkc_fe_burst_t ar_burst;

  assign ar_stream   = ar_out.user[AXUSER_STREAM_LSB+:STREAM_W];
  assign ar_in_range = 32'(ar_stream) < NUM_STREAMS;
  assign ar_err      = ar_out.err | ar_marked;
  assign ar_take     = ar_valid & rt_fe_burst_free_valid & (ar_in_range | aw_in_range | ~aw_valid);
  assign ar_burst    = mkc_fe_decode(ar_out.addr, ar_out.len, ar_out.size, ar_out.burst, ar_out.user,
                               LANE_BITS, rt_fe_burst_free_idx, ar_err);

  logic unused_ar_b_late;  // a read carries no B mode
  assign unused_ar_b_late = ar_out.b_late;

  // AWs of the same stream still ahead
  mkc_stream_t ahead_stream [SKID_ENTRIES];
  skid_count_t ar_ahead_same;

  always_comb begin
    ahead_stream[0] = aw_take ? aw_held_stream[1] : aw_held_stream[0];
    ahead_stream[1] = aw_held_stream[1];
    ar_ahead_same   = '0;
    for (int unsigned k = 0; k < SKID_ENTRIES; k++) begin
      if ((skid_count_t'(k) < ar_ahead_aged[0]) && (ahead_stream[k] == ar_stream)) begin
        ar_ahead_same = ar_ahead_same + 1'b1;
      end
    end
  end

  always_comb begin
    fe_all_rburst_alloc          = '0;
    fe_all_rburst_alloc.valid    = ar_take;
    fe_all_rburst_alloc.burst    = rt_fe_burst_free_idx;
    fe_all_rburst_alloc.id       = ar_out.id;
    fe_all_rburst_alloc.stream   = ar_stream;
    fe_all_rburst_alloc.relaxed  = ar_out.user[AXUSER_RO_BIT];
    fe_all_rburst_alloc.nosnoop  = ar_out.user[AXUSER_NS_BIT];
    fe_all_rburst_alloc.err      = ar_err;
    fe_all_rburst_alloc.aw_ahead = ar_ahead_same;
  end

  // READ BURST STORE AND RELEASE QUEUE
  // oe releases without backpressure. It holds at most NUM_RD_TRACKERS
  // bursts, so the release queue never fills.
  release_t      release_in;
  release_t      release_head;
  logic          release_valid;
  logic          release_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue cannot fill, which the checker asserts
  logic          release_ready;
  logic [RELQ_W-1:0] release_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          fetch_valid_q;
  logic          fetch_err_q;
  mkc_fe_burst_t fetch_burst;
  mkc_fe_burst_t rsplit_head;
  logic          rsplit_pop;

  assign release_in = '{burst: oe_fe_rburst_release.burst, err: oe_fe_rburst_release.err};

  mkc_fifo #(
    .WIDTH ($bits(release_t)),
    .DEPTH (NUM_RD_TRACKERS)
  ) u_release_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (oe_fe_rburst_release.valid),
    .in_ready  (release_ready),
    .in_data   (release_in),
    .out_valid (release_valid),
    .out_ready (release_pop),
    .out_data  (release_head),
    .level     (release_level)
  );

  // The store output holds while no new read is made, so the fetched burst
  // waits there until its last op has been split.
  assign release_pop = release_valid & (~fetch_valid_q | rsplit_pop);

  mkc_ram_1r1w #(
    .WIDTH ($bits(mkc_fe_burst_t)),
    .DEPTH (NUM_RD_TRACKERS)
  ) u_ar_store (
    .clk       (clk),
    .wr_en_i   (ar_take),
    .wr_addr_i (rt_fe_burst_free_idx[RBURST_W-1:0]),
    .wr_data_i (ar_burst),
    .rd_en_i   (release_pop),
    .rd_addr_i (release_head.burst[RBURST_W-1:0]),
    .rd_data_o (fetch_burst)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else if (release_pop | rsplit_pop) begin
      fetch_valid_q <= release_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (release_pop) begin
      fetch_err_q <= release_head.err;
    end
  end

  always_comb begin
    rsplit_head     = fetch_burst;
    rsplit_head.err = fetch_burst.err | fetch_err_q;
  end

  // READ SPLITTER
  logic       rsplit_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // a read op carries no relaxed bit and no beat total
  mkc_fe_op_t rsplit_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       rsplit_marked;
  logic       rsplit_tagged;
  logic       rd_issue;

  mkc_fe_splitter #(
    .DATA_WIDTH(DATA_WIDTH)
  ) u_rd_splitter (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (fetch_valid_q),
    .head       (rsplit_head),
    .head_pop   (rsplit_pop),
    .op_valid_q (rsplit_valid),
    .op_q       (rsplit_op),
    .op_take    (rd_issue)
  );

  mkc_fe_marks #(
    .NUM_BURSTS  (NUM_RD_TRACKERS),
    .NUM_STREAMS (NUM_STREAMS)
  ) u_rd_marks (
    .clk          (clk),
    .rst_n        (rst_n),
    .cu_all_abort (cu_all_abort),
    .alloc_valid  (ar_take),
    .alloc_burst  (rt_fe_burst_free_idx),
    .alloc_stream (ar_stream),
    .alloc_err    (ar_err),
    .done_valid   (rd_issue & rsplit_op.last),
    .done_burst   (rsplit_op.burst),
    .query_burst  (rsplit_op.burst),
    .query_stream (rsplit_op.stream),
    .query_marked (rsplit_marked),
    .stream_live  (rd_stream_live)
  );

  // READ OP ISSUE
  assign rsplit_tagged = ~rsplit_op.err & ~rsplit_marked;
  assign rd_issue      = rsplit_valid & (~rsplit_tagged | rt_fe_tag_free_valid);

  always_comb begin
    fe_all_rd_alloc              = '0;
    fe_all_rd_alloc.valid        = rd_issue;
    fe_all_rd_alloc.has_tag      = rsplit_tagged;
    fe_all_rd_alloc.tag          = rsplit_tagged ? rt_fe_tag_free_idx : '0;
    fe_all_rd_alloc.line_addr    = rsplit_op.line;
    fe_all_rd_alloc.stream       = rsplit_op.stream;
    fe_all_rd_alloc.nosnoop      = rsplit_op.nosnoop;
    fe_all_rd_alloc.burst        = rsplit_op.burst;
    fe_all_rd_alloc.last         = rsplit_op.last;
    fe_all_rd_alloc.first_row    = rsplit_op.first_row;
    fe_all_rd_alloc.beats_first  = rsplit_op.beats_first;
    fe_all_rd_alloc.beats_second = rsplit_op.beats_second;
  end

  // STREAM RANGE ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_cu_err[2] <= '0;
    end else begin
      fe_cu_err[2].valid <= (aw_take & ~aw_in_range) | (ar_take & ~ar_in_range);
      if (aw_take | ar_take) begin
        fe_cu_err[2].kind      <= ERR_STREAM_RANGE;
        fe_cu_err[2].stream    <= (aw_take & ~aw_in_range) ? aw_stream : ar_stream;
        fe_cu_err[2].tag_valid <= 1'b0;
        fe_cu_err[2].is_read   <= ~(aw_take & ~aw_in_range);
        fe_cu_err[2].tag       <= '0;
      end
    end
  end

  // STREAM BUSY
  // Requests count from their handshake, while still held in the skid buffers, and W line
  // ops from issue until their fe_wt_wline.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic [WQ_COUNT_W-1:0] wop_count_q;
    logic                  wop_add;
    logic                  wop_sub;
    logic                  held;

    always_comb begin
      held = 1'b0;
      for (int unsigned k = 0; k < SKID_ENTRIES; k++) begin
        held |= (skid_count_t'(k) < aw_held_q) && (aw_held_stream[k] == STREAM_W'(s));
        held |= (skid_count_t'(k) < ar_held_q) && (ar_held_stream[k] == STREAM_W'(s));
      end
    end

    assign wop_add = wr_issue & (wsplit_op.stream == STREAM_W'(s));
    assign wop_sub = fe_wt_wline.valid & (line_stream == STREAM_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wop_count_q <= '0;
      end else if (wop_add != wop_sub) begin
        wop_count_q <= wop_add ? wop_count_q + 1'b1 : wop_count_q - 1'b1;
      end
    end

    assign fe_cu_stream_busy[s] = held | wr_stream_live[s] | rd_stream_live[s]
                                | (wop_count_q != '0);
  end

endmodule
