// Unit testbench of the AXI front end against a line op model built from the AXI beats.
module tb_frontend;
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;

  parameter int unsigned DATA_WIDTH = 512;
  parameter int unsigned NUM_WR_TRACKERS = 64;
  parameter int unsigned NUM_RD_TRACKERS = 96;
  parameter int unsigned NUM_STREAMS = 32;
  parameter int unsigned NUM_SLICES = 8;  // accepted so that the top-level configurations apply

  localparam int unsigned STRB_W = DATA_WIDTH / 8;
  localparam int unsigned POISON_W = DATA_WIDTH / 64;
  localparam int unsigned ROWS = LINE_BYTES / STRB_W;
  localparam int unsigned LANE_BITS = $clog2(STRB_W);
  localparam int unsigned WORD_W = DATA_WIDTH + POISON_W * CHECK_W;

  typedef logic [DATA_WIDTH-1:0] row_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [POISON_W-1:0] poison_t;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // A falling edge at time 1 starts the asynchronous reset before the first clock edge.
  initial #1 rst_n = 1'b0;

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [ID_W-1:0]       axi_awid;
  logic [ADDR_W-1:0]     axi_awaddr;
  logic [LEN_W-1:0]      axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic [AXUSER_W-1:0]   axi_awuser;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [DATA_WIDTH-1:0] axi_wdata;
  logic [STRB_W-1:0]     axi_wstrb;
  logic                  axi_wlast;
  logic [POISON_W-1:0]   axi_wuser;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [ID_W-1:0]       axi_arid;
  logic [ADDR_W-1:0]     axi_araddr;
  logic [LEN_W-1:0]      axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [AXUSER_W-1:0]   axi_aruser;
  mkc_stream_state_e     cu_all_stream_state [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] rg_fe_b_late;
  mkc_abort_t            cu_all_abort;
  logic                  wt_fe_burst_free_valid;
  mkc_idx_t              wt_fe_burst_free_idx;
  logic                  wt_fe_tag_free_valid;
  mkc_idx_t              wt_fe_tag_free_idx;
  mkc_burst_alloc_t      fe_all_wburst_alloc;
  mkc_wr_alloc_t         fe_all_wr_alloc;
  mkc_wline_t            fe_wt_wline;
  logic                  rt_fe_burst_free_valid;
  mkc_idx_t              rt_fe_burst_free_idx;
  logic                  rt_fe_tag_free_valid;
  mkc_idx_t              rt_fe_tag_free_idx;
  mkc_burst_alloc_t      fe_all_rburst_alloc;
  mkc_burst_release_t    oe_fe_rburst_release;
  mkc_rd_alloc_t         fe_all_rd_alloc;
  logic                  fp_fe_wbuf_rd_valid;
  mkc_idx_t              fp_fe_wbuf_rd_tag;
  logic                  fp_fe_wbuf_rd_beat;
  logic                  fe_fp_wbuf_valid_q;
  logic [DATA_WIDTH-1:0] fe_fp_wbuf_data_q;
  logic [STRB_W-1:0]     fe_fp_wbuf_mask_q;
  logic [POISON_W-1:0]   fe_fp_wbuf_poison_q;
  logic [POISON_W-1:0]   fe_fp_wbuf_ded_q;
  mkc_err_event_t        fe_cu_err [FE_ERR_PORTS];
  logic [NUM_STREAMS-1:0] fe_cu_stream_busy;

  mkc_axi_frontend #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS)
  ) dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_awvalid            (axi_awvalid),
    .axi_awready            (axi_awready),
    .axi_awid               (axi_awid),
    .axi_awaddr             (axi_awaddr),
    .axi_awlen              (axi_awlen),
    .axi_awsize             (axi_awsize),
    .axi_awburst            (axi_awburst),
    .axi_awuser             (axi_awuser),
    .axi_wvalid             (axi_wvalid),
    .axi_wready             (axi_wready),
    .axi_wdata              (axi_wdata),
    .axi_wstrb              (axi_wstrb),
    .axi_wlast              (axi_wlast),
    .axi_wuser              (axi_wuser),
    .axi_arvalid            (axi_arvalid),
    .axi_arready            (axi_arready),
    .axi_arid               (axi_arid),
    .axi_araddr             (axi_araddr),
    .axi_arlen              (axi_arlen),
    .axi_arsize             (axi_arsize),
    .axi_arburst            (axi_arburst),
    .axi_aruser             (axi_aruser),
    .cu_all_stream_state    (cu_all_stream_state),
    .rg_fe_b_late           (rg_fe_b_late),
    .cu_all_abort           (cu_all_abort),
    .wt_fe_burst_free_valid (wt_fe_burst_free_valid),
    .wt_fe_burst_free_idx   (wt_fe_burst_free_idx),
    .wt_fe_tag_free_valid   (wt_fe_tag_free_valid),
    .wt_fe_tag_free_idx     (wt_fe_tag_free_idx),
    .fe_all_wburst_alloc    (fe_all_wburst_alloc),
    .fe_all_wr_alloc        (fe_all_wr_alloc),
    .fe_wt_wline            (fe_wt_wline),
    .rt_fe_burst_free_valid (rt_fe_burst_free_valid),
    .rt_fe_burst_free_idx   (rt_fe_burst_free_idx),
    .rt_fe_tag_free_valid   (rt_fe_tag_free_valid),
    .rt_fe_tag_free_idx     (rt_fe_tag_free_idx),
    .fe_all_rburst_alloc    (fe_all_rburst_alloc),
    .oe_fe_rburst_release   (oe_fe_rburst_release),
    .fe_all_rd_alloc        (fe_all_rd_alloc),
    .fp_fe_wbuf_rd_valid    (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag      (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat     (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_valid_q     (fe_fp_wbuf_valid_q),
    .fe_fp_wbuf_data_q      (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q      (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q    (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q       (fe_fp_wbuf_ded_q),
    .fe_cu_err              (fe_cu_err),
    .fe_cu_stream_busy      (fe_cu_stream_busy)
  );

  // MODEL RECORDS
  typedef class burst_rec;

  class line_op;
    mkc_line_addr_t      line;
    int unsigned         first_beat;
    int unsigned         beats;
    bit                  first_row;
    int unsigned         beats_first;
    int unsigned         beats_second;
    bit                  last;
    logic [7:0]          bytes [LINE_BYTES];
    bit [LINE_BYTES-1:0] mask;
    bit [CHUNKS-1:0]     poison;
    bit                  has_tag;
    int unsigned         tag;
    int unsigned         rows_checked;
    burst_rec            parent;
  endclass

  class burst_rec;
    bit               is_write;
    int unsigned      number;
    mkc_axi_id_t      id;
    logic [ADDR_W-1:0] addr;
    int unsigned      beats;
    int unsigned      size;
    int unsigned      kind;
    mkc_stream_t      stream;
    bit               relaxed;
    bit               nosnoop;
    row_t             data [];
    strb_t            strb [];
    poison_t          wuser [];
    longint           beat_cycle [];
    line_op           ops [$];
    int unsigned      ops_issued;
    int unsigned      lag;
    bit               lead;
    longint           aw_cycle;
    int unsigned      index;
    bit               err;
    bit               marked;
    bit               release_err;
    bit               range_error;
    bit               b_late;
    longint           mark_cycle;
  endclass

  typedef struct {
    longint      cycle;
    int unsigned tag;
    int unsigned row;
    line_op      op;
    int          flip_chunk;   // -1 when nothing is injected
    int unsigned flips;
  } wbuf_read_t;

  typedef struct {
    longint      cycle;
    line_op      op;
  } readback_t;

  typedef struct {
    longint      cycle;
    bit          is_read;
    mkc_stream_t stream;
  } range_expect_t;

  typedef struct {
    longint      cycle;
    int unsigned pool;
    int unsigned index;
  } free_event_t;

  localparam int unsigned POOL_WBURST = 0;
  localparam int unsigned POOL_WTAG = 1;
  localparam int unsigned POOL_RBURST = 2;
  localparam int unsigned POOL_RTAG = 3;

  // TEST STATE
  longint        cycle;
  int unsigned   errors;
  longint        last_progress;
  int unsigned   burst_number;

  burst_rec      wr_bursts [$];      // generated, in AW order, until their W is done
  burst_rec      wr_split [$];       // accepted, not fully split
  line_op        wline_wait [$];     // issued, waiting for fe_wt_wline
  burst_rec      rd_bursts [$];      // generated, in AR order, until accepted
  burst_rec      rd_waiting [$];     // accepted, not yet released
  burst_rec      rd_split [$];       // released, not fully split
  readback_t     readback [$];
  wbuf_read_t    wbuf_reads [$];
  range_expect_t range_expect [$];
  free_event_t   free_events [$];
  burst_rec      aw_sent [$];        // AW handshaken at the port, not yet allocated
  burst_rec      ar_sent [$];

  bit            pool_busy [4][MAX_TRACKERS];
  int unsigned   pool_size [4];
  int unsigned   aw_index;            // next AW to present, in wr_bursts
  int unsigned   w_burst;             // burst whose W beats are being presented
  int unsigned   w_beat;
  int unsigned   ar_index;
  logic [NUM_STREAMS-1:0] busy_expect;
  bit            check_cycle_one;
  int unsigned   abort_run;
  mkc_stream_t   abort_run_stream;
  bit            in_reset;

  // knobs, set per phase
  int unsigned   aw_rate;
  int unsigned   w_rate;
  int unsigned   ar_rate;
  int unsigned   offer_rate;
  int unsigned   release_rate;
  int unsigned   free_delay;
  int unsigned   read_delay;
  int unsigned   read_rate;
  int unsigned   abort_rate;
  int unsigned   state_rate;
  int unsigned   inject_rate;
  bit            random_offers;

  // measured
  longint        w_first;
  longint        w_last;
  int unsigned   w_count;
  longint        rd_first;
  longint        rd_last;
  int unsigned   rd_count;
  int unsigned   sec_seen;
  int unsigned   ded_seen;
  int unsigned   untagged_wr;
  int unsigned   untagged_rd;
  int unsigned   poison_seen;
  int unsigned   range_seen;
  int unsigned   tagged_wr;
  int unsigned   tagged_rd;
  int unsigned   rows_read;
  int unsigned   abort_at_accept;
  int unsigned   abort_at_issue;

  // flips applied by the injection hook in the RAM, waiting for the read of their row
  typedef struct {
    int unsigned address;
    int          chunk;
    int unsigned flips;
  } hook_flip_t;

  hook_flip_t    hook_armed [$];
  hook_flip_t    hook_landed [$];
  int unsigned   hook_seen;
  int unsigned   hook_reads;
  int unsigned   hook_sec;
  int unsigned   hook_ded;

  function automatic int unsigned rnd(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  // BURST MODEL
  // Beat addresses, byte lanes and line op boundaries follow the AXI4 rules
  // and the line op rules of the interface specification.
  function automatic longint unsigned beat_address(burst_rec b, int unsigned n);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned boundary;
    longint unsigned address;
    bytes   = longint'(1) << b.size;
    aligned = (b.addr / bytes) * bytes;
    if (b.kind == AXI_BURST_FIXED || n == 0) begin
      return b.addr;
    end
    address = aligned + n * bytes;
    if (b.kind == AXI_BURST_WRAP) begin
      boundary = (b.addr / (bytes * b.beats)) * (bytes * b.beats);
      if (address >= boundary + bytes * b.beats) begin
        address -= bytes * b.beats;
      end
    end
    return address;
  endfunction

  function automatic strb_t beat_lanes(burst_rec b, int unsigned n);
    longint unsigned address;
    longint unsigned bytes;
    longint unsigned lower;
    longint unsigned upper;
    longint unsigned base;
    strb_t           lanes;
    address = beat_address(b, n);
    bytes   = longint'(1) << b.size;
    base    = (address / STRB_W) * STRB_W;
    lower   = address - base;
    upper   = (address / bytes) * bytes + bytes - 1 - base;
    lanes   = '0;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      lanes[i] = (i >= lower) && (i <= upper);
    end
    return lanes;
  endfunction

  function automatic void build_ops(burst_rec b);
    longint unsigned address;
    longint unsigned previous;
    longint unsigned boundary;
    longint unsigned bytes;
    line_op          op;
    int unsigned     row;
    bit              start;
    bytes    = longint'(1) << b.size;
    boundary = (b.addr / (bytes * b.beats)) * (bytes * b.beats);
    previous = 0;
    for (int unsigned n = 0; n < b.beats; n++) begin
      address = beat_address(b, n);
      start = (n == 0);
      if (n > 0 && b.kind != AXI_BURST_FIXED) begin
        start = (address >> OFFSET_W) != (previous >> OFFSET_W);
        if (b.kind == AXI_BURST_WRAP && b.addr != boundary && address == boundary) begin
          start = 1'b1;
        end
      end
      previous = address;
      row = (ROWS == 2) ? int'((address >> 5) & 1) : 0;
      if (start) begin
        op = new();
        op.line       = mkc_line_addr_t'(address >> OFFSET_W);
        op.first_beat = n;
        op.first_row  = row[0];
        op.mask       = '0;
        op.poison     = '0;
        op.parent     = b;
        for (int unsigned i = 0; i < LINE_BYTES; i++) begin
          op.bytes[i] = 'x;
        end
        b.ops.push_back(op);
      end
      op.beats++;
      if (row[0] == op.first_row && op.beats_second == 0) begin
        op.beats_first++;
      end else if (row[0] != op.first_row) begin
        op.beats_second++;
      end else begin
        fail($sformatf("model: burst %0d goes back to an earlier row inside one line op", b.number
             ));
      end
      if (b.is_write) begin
        for (int unsigned i = 0; i < STRB_W; i++) begin
          if (b.strb[n][i]) begin
            op.bytes[row * STRB_W + i] = b.data[n][8*i+:8];
            op.mask[row * STRB_W + i]  = 1'b1;
          end
        end
        for (int unsigned k = 0; k < POISON_W; k++) begin
          if (b.wuser[n][k] && (|b.strb[n][8*k+:8])) begin
            op.poison[row*POISON_W+k] = 1'b1;
          end
        end
      end
    end
    b.ops[$].last = 1'b1;
  endfunction

  // BURST GENERATION
  // mode 0: random, mode 1: full single-line writes, mode 2: full eight-line reads
  function automatic burst_rec make_burst(bit is_write, int unsigned mode);
    burst_rec        b;
    int unsigned     pick;
    longint unsigned bytes;
    longint unsigned room;
    int unsigned     strobe_mode;
    strb_t           lanes;
    b = new();
    b.is_write = is_write;
    b.number   = burst_number++;
    b.id       = mkc_axi_id_t'($urandom);
    b.addr     = {$urandom, $urandom};
    b.aw_cycle = -1;
    b.mark_cycle = -1;
    if (mode == 0) begin
      b.size = chance(50) ? LANE_BITS : rnd(0, LANE_BITS);
      pick   = rnd(0, 99);
      b.kind = (pick < 60) ? AXI_BURST_INCR : (pick < 80) ? AXI_BURST_WRAP : AXI_BURST_FIXED;
    end else begin
      b.size = LANE_BITS;
      b.kind = AXI_BURST_INCR;
    end
    bytes = longint'(1) << b.size;
    if (mode == 1) begin
      b.beats = ROWS;
      b.addr  = b.addr & ~longint'(LINE_BYTES - 1);
    end else if (mode == 2) begin
      b.beats = 8 * ROWS;
      b.addr  = b.addr & ~longint'(8 * LINE_BYTES - 1);
    end else if (b.kind == AXI_BURST_WRAP) begin
      b.beats = 2 << rnd(0, 3);
      b.addr  = b.addr & ~(bytes - 1);
    end else if (b.kind == AXI_BURST_FIXED) begin
      b.beats = rnd(1, 16);
      if (chance(60)) begin
        b.addr = b.addr & ~(bytes - 1);
      end
    end else begin
      pick    = rnd(0, 99);
      b.beats = (pick < 70) ? rnd(1, 8) : (pick < 95) ? rnd(9, 64) : rnd(65, 256);
      if (chance(60)) begin
        b.addr = b.addr & ~(bytes - 1);
      end
      room = (4096 - ((b.addr & 12'hfff) & ~(bytes - 1))) / bytes;
      if (b.beats > room) begin
        b.beats = int'(room);
      end
    end
    if (NUM_STREAMS < MAX_STREAMS && mode == 0 && chance(8)) begin
      b.stream = mkc_stream_t'(rnd(NUM_STREAMS, MAX_STREAMS - 1));
    end else begin
      b.stream = mkc_stream_t'(rnd(0, NUM_STREAMS - 1));
    end
    b.relaxed = (mode == 0) && chance(30);
    b.nosnoop = (mode == 0) && chance(30);
    if (is_write) begin
      b.data       = new[b.beats];
      b.strb       = new[b.beats];
      b.wuser      = new[b.beats];
      b.beat_cycle = new[b.beats];
      strobe_mode  = rnd(0, 99);
      for (int unsigned n = 0; n < b.beats; n++) begin
        for (int unsigned w = 0; w < DATA_WIDTH / 32; w++) begin
          b.data[n][32*w+:32] = $urandom;
        end
        lanes = beat_lanes(b, n);
        // The bridge takes WSTRB as given, so a few bursts strobe lanes
        // outside the beat address as well.
        if (mode != 0 || strobe_mode < 50) begin
          b.strb[n] = lanes;
        end else if (strobe_mode < 85) begin
          for (int unsigned w = 0; w < STRB_W / 32; w++) begin
            b.strb[n][32*w+:32] = $urandom & $urandom;
          end
          b.strb[n] &= lanes;
        end else if (strobe_mode < 95) begin
          b.strb[n] = chance(50) ? '0 : lanes;
        end else begin
          for (int unsigned w = 0; w < STRB_W / 32; w++) begin
            b.strb[n][32*w+:32] = $urandom;
          end
        end
        b.wuser[n]      = (mode == 0 && chance(10)) ? poison_t'($urandom) : '0;
        b.beat_cycle[n] = -1;
      end
      pick = rnd(0, 99);
      b.lead = (mode == 0) && (pick < 10);
      b.lag  = (mode != 0 || pick < 40) ? 0 : rnd(1, 64);
    end
    build_ops(b);
    return b;
  endfunction

  // POOLS
  function automatic int pick_free(int unsigned pool);
    int unsigned start;
    int unsigned index;
    start = random_offers ? rnd(0, pool_size[pool] - 1) : 0;
    for (int unsigned i = 0; i < pool_size[pool]; i++) begin
      index = (start + i) % pool_size[pool];
      if (!pool_busy[pool][index]) begin
        return int'(index);
      end
    end
    return -1;
  endfunction

  function automatic void schedule_free(int unsigned pool, int unsigned index, int unsigned delay);
    free_event_t event_entry;
    event_entry.cycle = cycle + longint'(delay);
    event_entry.pool  = pool;
    event_entry.index = index;
    free_events.push_back(event_entry);
  endfunction

  // RESET OF THE MODEL
  task automatic clear_model();
    wr_bursts.delete();
    wr_split.delete();
    wline_wait.delete();
    rd_bursts.delete();
    rd_waiting.delete();
    rd_split.delete();
    readback.delete();
    wbuf_reads.delete();
    range_expect.delete();
    free_events.delete();
    aw_sent.delete();
    ar_sent.delete();
    for (int unsigned p = 0; p < 4; p++) begin
      for (int unsigned i = 0; i < MAX_TRACKERS; i++) begin
        pool_busy[p][i] = 1'b0;
      end
    end
    aw_index    = 0;
    w_burst     = 0;
    w_beat      = 0;
    ar_index    = 0;
    busy_expect = '0;
    abort_run   = 0;
  endtask

  task automatic drive_idle();
    axi_awvalid            <= 1'b0;
    axi_wvalid             <= 1'b0;
    axi_arvalid            <= 1'b0;
    cu_all_abort           <= '0;
    wt_fe_burst_free_valid <= 1'b0;
    wt_fe_tag_free_valid   <= 1'b0;
    rt_fe_burst_free_valid <= 1'b0;
    rt_fe_tag_free_valid   <= 1'b0;
    oe_fe_rburst_release   <= '0;
    fp_fe_wbuf_rd_valid    <= 1'b0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      cu_all_stream_state[s] <= STREAM_NORMAL;
    end
    rg_fe_b_late <= '0;
  endtask

  // MONITOR
  function automatic void sample_at_handshake(burst_rec b);
    b.range_error = 32'(b.stream) >= NUM_STREAMS;
    b.err         = b.range_error || cu_all_stream_state[b.stream] != STREAM_NORMAL
                 || (cu_all_abort.valid && cu_all_abort.stream == b.stream);
    b.b_late      = b.is_write && !b.range_error && rg_fe_b_late[b.stream];
  endfunction

  // Runs at each rising edge on the values of the cycle that just ended.
  task automatic monitor();
    burst_rec b;
    line_op   op;
    bit       untagged;
    bit       abort_hit;

    if (fe_cu_stream_busy != busy_expect) begin
      fail($sformatf("stream busy %h, expected %h", fe_cu_stream_busy, busy_expect));
    end

    // AXI handshakes
    if (check_cycle_one) begin
      check_cycle_one = 1'b0;
      if (!(axi_awvalid && axi_awready && axi_arvalid && axi_arready)) begin
        fail("AW and AR presented in cycle 1 after reset were not accepted in cycle 1");
      end
    end
    // The stream state and the B mode count at the handshake, and an abort of the stream
    // from then until the burst is passed on marks it as err.
    if (cu_all_abort.valid) begin
      foreach (aw_sent[i]) begin
        if (aw_sent[i].stream == cu_all_abort.stream) aw_sent[i].err = 1'b1;
      end
      foreach (ar_sent[i]) begin
        if (ar_sent[i].stream == cu_all_abort.stream) ar_sent[i].err = 1'b1;
      end
    end
    if (axi_awvalid && axi_awready) begin
      b = wr_bursts[aw_index];
      b.aw_cycle = cycle;
      sample_at_handshake(b);
      aw_sent.push_back(b);
      aw_index++;
    end
    if (axi_wvalid && axi_wready) begin
      b = wr_bursts[w_burst];
      b.beat_cycle[w_beat] = cycle;
      if (w_first < 0) begin
        w_first = cycle;
      end
      w_last = cycle;
      w_count++;
      w_beat++;
      if (w_beat == b.beats) begin
        w_beat = 0;
        w_burst++;
      end
    end
    if (axi_arvalid && axi_arready) begin
      b = rd_bursts[ar_index];
      sample_at_handshake(b);
      ar_sent.push_back(b);
      ar_index++;
    end

    // abort marks of bursts accepted in earlier cycles
    if (cu_all_abort.valid) begin
      foreach (wr_split[i]) begin
        if (wr_split[i].stream == cu_all_abort.stream && !wr_split[i].marked) begin
          wr_split[i].marked     = 1'b1;
          wr_split[i].mark_cycle = cycle;
        end
      end
      foreach (rd_waiting[i]) begin
        if (rd_waiting[i].stream == cu_all_abort.stream && !rd_waiting[i].marked) begin
          rd_waiting[i].marked     = 1'b1;
          rd_waiting[i].mark_cycle = cycle;
        end
      end
      foreach (rd_split[i]) begin
        if (rd_split[i].stream == cu_all_abort.stream && !rd_split[i].marked) begin
          rd_split[i].marked     = 1'b1;
          rd_split[i].mark_cycle = cycle;
        end
      end
    end

    // write burst accept
    if (fe_all_wburst_alloc.valid) begin
      if (aw_sent.size() == 0) begin
        fail("fe_all_wburst_alloc without an AW");
      end else begin
        b = aw_sent.pop_front();
        b.index       = fe_all_wburst_alloc.burst;
        b.marked      = b.err || (cu_all_abort.valid && cu_all_abort.stream == b.stream);
        abort_at_accept += (!b.err && b.marked) ? 1 : 0;
        if (!wt_fe_burst_free_valid || fe_all_wburst_alloc.burst != wt_fe_burst_free_idx) begin
          fail("write burst entry is not the offered one");
        end
        if (fe_all_wburst_alloc.id != b.id || fe_all_wburst_alloc.stream != b.stream
            || fe_all_wburst_alloc.relaxed != b.relaxed || fe_all_wburst_alloc.nosnoop != b.nosnoop
            || fe_all_wburst_alloc.err != b.err || fe_all_wburst_alloc.b_late != b.b_late) begin
          fail($sformatf(
               "write burst %0d accept fields differ (err %0d expected %0d, B mode %0d expected %0d)",
               b.number,
               fe_all_wburst_alloc.err,
               b.err,
               fe_all_wburst_alloc.b_late,
               b.b_late
               ));
        end
        pool_busy[POOL_WBURST][b.index] = 1'b1;
        wr_split.push_back(b);
        if (b.range_error) begin
          range_expect.push_back('{cycle: cycle, is_read: 1'b0, stream: b.stream});
        end
        last_progress = cycle;
      end
    end

    // read burst accept
    if (fe_all_rburst_alloc.valid) begin
      if (ar_sent.size() == 0) begin
        fail("fe_all_rburst_alloc without an AR");
      end else begin
        b = ar_sent.pop_front();
        b.index       = fe_all_rburst_alloc.burst;
        b.marked      = b.err || (cu_all_abort.valid && cu_all_abort.stream == b.stream);
        abort_at_accept += (!b.err && b.marked) ? 1 : 0;
        if (!rt_fe_burst_free_valid || fe_all_rburst_alloc.burst != rt_fe_burst_free_idx) begin
          fail("read burst entry is not the offered one");
        end
        if (fe_all_rburst_alloc.id != b.id || fe_all_rburst_alloc.stream != b.stream
            || fe_all_rburst_alloc.relaxed != b.relaxed || fe_all_rburst_alloc.nosnoop != b.nosnoop
            || fe_all_rburst_alloc.err != b.err || fe_all_rburst_alloc.b_late) begin
          fail($sformatf("read burst %0d accept fields differ", b.number));
        end
        pool_busy[POOL_RBURST][b.index] = 1'b1;
        rd_waiting.push_back(b);
        if (b.range_error) begin
          range_expect.push_back('{cycle: cycle, is_read: 1'b1, stream: b.stream});
        end
        last_progress = cycle;
      end
    end

    // write line ops
    if (fe_all_wr_alloc.valid) begin
      if (wr_split.size() == 0) begin
        fail("write line op without an accepted burst");
      end else begin
        b  = wr_split[0];
        op = b.ops[b.ops_issued];
        abort_hit = cu_all_abort.valid && cu_all_abort.stream == b.stream;
        untagged  = b.marked || abort_hit;
        abort_at_issue += (abort_hit && b.mark_cycle == cycle) ? 1 : 0;
        if (fe_all_wr_alloc.burst != b.index || fe_all_wr_alloc.line_addr != op.line
            || fe_all_wr_alloc.stream != b.stream || fe_all_wr_alloc.relaxed != b.relaxed
            || fe_all_wr_alloc.nosnoop != b.nosnoop || fe_all_wr_alloc.last != op.last) begin
          fail($sformatf(
               "write op %0d of burst %0d: line %h last %0d burst %0d, expected line %h last %0d burst %0d",
               b.ops_issued,
               b.number,
               fe_all_wr_alloc.line_addr,
               fe_all_wr_alloc.last,
               fe_all_wr_alloc.burst,
               op.line,
               op.last,
               b.index
               ));
        end
        if (fe_all_wr_alloc.has_tag != !untagged) begin
          fail($sformatf(
               "write op of burst %0d has_tag %0d, expected %0d",
               b.number,
               fe_all_wr_alloc.has_tag,
               !untagged
               ));
        end
        op.has_tag = fe_all_wr_alloc.has_tag;
        op.tag     = fe_all_wr_alloc.tag;
        if (op.has_tag) begin
          if (!wt_fe_tag_free_valid || fe_all_wr_alloc.tag != wt_fe_tag_free_idx
              || pool_busy[POOL_WTAG][op.tag]) begin
            fail("write op took a tag that was not offered");
          end
          pool_busy[POOL_WTAG][op.tag] = 1'b1;
          tagged_wr++;
        end else begin
          untagged_wr++;
        end
        wline_wait.push_back(op);
        b.ops_issued++;
        if (op.last) begin
          void'(wr_split.pop_front());
        end
        last_progress = cycle;
      end
    end

    // write lines
    if (fe_wt_wline.valid) begin
      if (wline_wait.size() == 0) begin
        fail("fe_wt_wline without a line op");
      end else begin
        op = wline_wait.pop_front();
        b  = op.parent;
        if (fe_wt_wline.has_tag != op.has_tag || (op.has_tag && fe_wt_wline.tag != op.tag)
            || fe_wt_wline.burst != b.index || fe_wt_wline.wlast != op.last
            || fe_wt_wline.full != (&op.mask)) begin
          fail($sformatf(
               "wline of burst %0d op at beat %0d differs (full %0d expected %0d)",
               b.number,
               op.first_beat,
               fe_wt_wline.full,
               &op.mask
               ));
        end
        for (int unsigned n = op.first_beat; n < op.first_beat + op.beats; n++) begin
          if (b.beat_cycle[n] < 0 || b.beat_cycle[n] >= cycle) begin
            fail($sformatf("wline of burst %0d before its beat %0d was taken", b.number, n));
          end
        end
        if (fe_cu_err[1].valid != (op.has_tag && (|op.poison))) begin
          fail($sformatf(
               "device poison event %0d, expected %0d",
               fe_cu_err[1].valid,
               op.has_tag && (|op.poison)
               ));
        end else if (fe_cu_err[1].valid) begin
          poison_seen++;
          if (fe_cu_err[1].stream != b.stream || fe_cu_err[1].tag != mkc_idx_t'(op.tag)) begin
            fail("device poison event fields differ");
          end
        end
        if (op.has_tag) begin
          readback.push_back('{cycle: cycle + 1 + longint'(rnd(0, read_delay)), op: op});
        end
        if (op.last) begin
          schedule_free(POOL_WBURST, b.index, rnd(1, free_delay + 1));
        end
        last_progress = cycle;
      end
    end else if (fe_cu_err[1].valid) begin
      fail("device poison event without a line");
    end

    // read bursts released this cycle by the oe model
    if (oe_fe_rburst_release.valid) begin
      b = null;
      foreach (rd_waiting[i]) begin
        if (rd_waiting[i].index == oe_fe_rburst_release.burst) begin
          b = rd_waiting[i];
          rd_waiting.delete(i);
          break;
        end
      end
      if (b == null) begin
        fail("testbench released a burst it does not hold");
      end else begin
        b.release_err = oe_fe_rburst_release.err;
        rd_split.push_back(b);
      end
    end

    // read line ops
    if (fe_all_rd_alloc.valid) begin
      if (rd_split.size() == 0) begin
        fail("read line op without a released burst");
      end else begin
        b  = rd_split[0];
        op = b.ops[b.ops_issued];
        abort_hit = cu_all_abort.valid && cu_all_abort.stream == b.stream;
        untagged  = b.marked || b.release_err || abort_hit;
        abort_at_issue += (abort_hit && b.mark_cycle == cycle) ? 1 : 0;
        if (fe_all_rd_alloc.burst != b.index || fe_all_rd_alloc.line_addr != op.line
            || fe_all_rd_alloc.stream != b.stream || fe_all_rd_alloc.nosnoop != b.nosnoop
            || fe_all_rd_alloc.last != op.last || fe_all_rd_alloc.first_row != op.first_row
            || 32'(fe_all_rd_alloc.beats_first) != op.beats_first
            || 32'(fe_all_rd_alloc.beats_second) != op.beats_second) begin
          fail($sformatf(
               "read op %0d of burst %0d: line %h row %0d beats %0d+%0d last %0d, expected line %h row %0d beats %0d+%0d last %0d",
               b.ops_issued,
               b.number,
               fe_all_rd_alloc.line_addr,
               fe_all_rd_alloc.first_row,
               fe_all_rd_alloc.beats_first,
               fe_all_rd_alloc.beats_second,
               fe_all_rd_alloc.last,
               op.line,
               op.first_row,
               op.beats_first,
               op.beats_second,
               op.last
               ));
        end
        if (fe_all_rd_alloc.has_tag != !untagged) begin
          fail($sformatf(
               "read op of burst %0d has_tag %0d, expected %0d",
               b.number,
               fe_all_rd_alloc.has_tag,
               !untagged
               ));
        end
        if (fe_all_rd_alloc.has_tag) begin
          if (!rt_fe_tag_free_valid || fe_all_rd_alloc.tag != rt_fe_tag_free_idx
              || pool_busy[POOL_RTAG][fe_all_rd_alloc.tag]) begin
            fail("read op took a tag that was not offered");
          end
          pool_busy[POOL_RTAG][fe_all_rd_alloc.tag] = 1'b1;
          schedule_free(POOL_RTAG, fe_all_rd_alloc.tag, rnd(1, free_delay + 1));
          tagged_rd++;
        end else begin
          untagged_rd++;
        end
        if (rd_first < 0) begin
          rd_first = cycle;
        end
        rd_last = cycle;
        rd_count++;
        b.ops_issued++;
        if (op.last) begin
          void'(rd_split.pop_front());
          schedule_free(POOL_RBURST, b.index, rnd(1, free_delay + 1));
        end
        last_progress = cycle;
      end
    end

    // stream range errors
    if (fe_cu_err[2].valid) begin
      range_seen++;
      if (range_expect.size() == 0) begin
        fail("unexpected stream range error");
      end else begin
        if (fe_cu_err[2].is_read != range_expect[0].is_read
            || fe_cu_err[2].stream != range_expect[0].stream
            || fe_cu_err[2].kind != ERR_STREAM_RANGE) begin
          fail("stream range error fields differ");
        end
        void'(range_expect.pop_front());
      end
    end
    if (range_expect.size() > 0 && range_expect[0].cycle + 2 < cycle) begin
      fail("stream range error missing");
      void'(range_expect.pop_front());
    end

    // write buffer read data
    if (wbuf_reads.size() > 0 && wbuf_reads[0].cycle == cycle) begin
      check_wbuf_read(wbuf_reads.pop_front());
    end else begin
      if (fe_fp_wbuf_valid_q) begin
        fail("write buffer data without a read");
      end
      if (fe_cu_err[0].valid) begin
        fail("corrected error event without a read");
      end
    end

    // stream busy from the model, for the next cycle
    busy_expect = '0;
    foreach (aw_sent[i]) begin
      if (32'(aw_sent[i].stream) < NUM_STREAMS) busy_expect[aw_sent[i].stream] = 1'b1;
    end
    foreach (ar_sent[i]) begin
      if (32'(ar_sent[i].stream) < NUM_STREAMS) busy_expect[ar_sent[i].stream] = 1'b1;
    end
    foreach (wr_split[i]) begin
      if (32'(wr_split[i].stream) < NUM_STREAMS) busy_expect[wr_split[i].stream] = 1'b1;
    end
    foreach (wline_wait[i]) begin
      if (32'(wline_wait[i].parent.stream) < NUM_STREAMS)
        busy_expect[wline_wait[i].parent.stream] = 1'b1;
    end
    foreach (rd_waiting[i]) begin
      if (32'(rd_waiting[i].stream) < NUM_STREAMS) busy_expect[rd_waiting[i].stream] = 1'b1;
    end
    foreach (rd_split[i]) begin
      if (32'(rd_split[i].stream) < NUM_STREAMS) busy_expect[rd_split[i].stream] = 1'b1;
    end
  endtask

  task automatic check_wbuf_read(wbuf_read_t read);
    line_op          op;
    strb_t           mask;
    poison_t         poison;
    poison_t         ded;
    poison_t         enabled;
    bit              sec;
    op = read.op;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      mask[i] = op.mask[read.row*STRB_W+i];
    end
    for (int unsigned k = 0; k < POISON_W; k++) begin
      poison[k]  = op.poison[read.row * POISON_W + k];
      enabled[k] = |mask[8*k+:8];
    end
    ded = '0;
    sec = 1'b0;
    if (read.flip_chunk >= 0 && enabled[read.flip_chunk]) begin
      if (read.flips == 1) begin
        sec = 1'b1;
      end else begin
        ded[read.flip_chunk] = 1'b1;
      end
    end
    if (!fe_fp_wbuf_valid_q) begin
      fail($sformatf("write buffer read of tag %0d row %0d got no data", read.tag, read.row));
      return;
    end
    if (fe_fp_wbuf_mask_q != mask || fe_fp_wbuf_poison_q != poison || fe_fp_wbuf_ded_q != ded) begin
      fail($sformatf(
           "tag %0d row %0d: mask %h poison %h ded %h, expected %h %h %h",
           read.tag,
           read.row,
           fe_fp_wbuf_mask_q,
           fe_fp_wbuf_poison_q,
           fe_fp_wbuf_ded_q,
           mask,
           poison,
           ded
           ));
    end
    for (int unsigned i = 0; i < STRB_W; i++) begin
      if (mask[i] && !ded[i/8] && fe_fp_wbuf_data_q[8*i+:8] !== op.bytes[read.row*STRB_W+i]) begin
        fail($sformatf(
             "tag %0d row %0d byte %0d: %h, expected %h",
             read.tag,
             read.row,
             i,
             fe_fp_wbuf_data_q[8*i+:8],
             op.bytes[read.row*STRB_W+i]
             ));
        break;
      end
    end
    if (fe_cu_err[0].valid != sec) begin
      fail($sformatf("corrected error event %0d, expected %0d", fe_cu_err[0].valid, sec));
    end else if (sec) begin
      sec_seen++;
      if (fe_cu_err[0].tag != mkc_idx_t'(read.tag) || fe_cu_err[0].stream != op.parent.stream
          || fe_cu_err[0].kind != EVT_WBUF_SEC) begin
        fail("corrected error event fields differ");
      end
    end
    if (ded != '0) begin
      ded_seen++;
    end
    if (read.flip_chunk >= 0 && enabled[read.flip_chunk]) begin
      hook_sec += (sec && read.flips == 1) ? 1 : 0;
      hook_ded += (ded != '0 && read.flips == 2) ? 1 : 0;
    end
    op.rows_checked++;
    rows_read++;
    if (op.rows_checked == ROWS) begin
      schedule_free(POOL_WTAG, op.tag, rnd(1, free_delay + 1));
    end
  endtask

  // INJECTION HOOK
  // Arms one flip through the hook on the next write of the given row of any tag, then sends a
  // full line write. The read of that row must see the single- or double-bit error.
  task automatic hook_case(int unsigned row, int chunk, int unsigned flips, bit check_bits);
    logic [WORD_W-1:0] mask;
    int unsigned       bit_a;
    int unsigned       bit_b;
    bit_a = check_bits ? rnd(64, 71) : rnd(0, 63);
    bit_b = (bit_a + rnd(1, 71)) % 72;
    mask  = '0;
    mask[chunk_bit(chunk, bit_a)] = 1'b1;
    if (flips == 2) begin
      mask[chunk_bit(chunk, bit_b)] = 1'b1;
    end
    dut.u_wbuf.u_ram.u_ram_inject.arm(-1, int'(row), ROWS, mask);
    hook_armed.push_back('{address: 0, chunk: chunk, flips: flips});
    wr_bursts.push_back(make_burst(1'b1, 1));
    wait_done("injection hook", 2000);
  endtask

  function automatic void hook_collect();
    if (dut.u_wbuf.u_ram.u_ram_inject.injected != hook_seen) begin
      hook_flip_t flip;
      hook_seen++;
      if (hook_armed.size() == 0) begin
        fail("injection hook fired without being armed");
        return;
      end
      flip         = hook_armed.pop_front();
      flip.address = dut.u_wbuf.u_ram.u_ram_inject.last_address;
      hook_landed.push_back(flip);
    end
  endfunction

  // DRIVERS
  // Run after the monitor and set the inputs of the next cycle.
  task automatic drive();
    burst_rec  b;
    int        index;
    bit        w_ready_to_go;
    readback_t entry;
    wbuf_read_t read;
    int unsigned address;
    int unsigned bit_a;
    int unsigned bit_b;
    int unsigned pick;
    mkc_stream_t abort_stream;
    logic [WORD_W-1:0] word;

    // frees that are due
    for (int i = free_events.size() - 1; i >= 0; i--) begin
      if (free_events[i].cycle <= cycle) begin
        pool_busy[free_events[i].pool][free_events[i].index] = 1'b0;
        free_events.delete(i);
      end
    end

    // AW
    if (!(axi_awvalid && !axi_awready)) begin
      if (aw_index < wr_bursts.size() && (chance(aw_rate) || check_cycle_one)) begin
        b = wr_bursts[aw_index];
        axi_awvalid <= 1'b1;
        axi_awid    <= b.id;
        axi_awaddr  <= b.addr;
        axi_awlen   <= LEN_W'(b.beats - 1);
        axi_awsize  <= 3'(b.size);
        axi_awburst <= 2'(b.kind);
        axi_awuser  <= {b.nosnoop, b.relaxed, b.stream};
      end else begin
        axi_awvalid <= 1'b0;
        axi_awaddr  <= 'x;
      end
    end

    // W, in AW order, after the lag of the burst unless it leads its AW
    if (!(axi_wvalid && !axi_wready)) begin
      w_ready_to_go = 1'b0;
      if (w_burst < wr_bursts.size()) begin
        b = wr_bursts[w_burst];
        w_ready_to_go = b.lead || (b.aw_cycle >= 0 && cycle >= b.aw_cycle + longint'(b.lag));
      end
      if (w_ready_to_go && chance(w_rate)) begin
        axi_wvalid <= 1'b1;
        axi_wdata  <= b.data[w_beat];
        axi_wstrb  <= b.strb[w_beat];
        axi_wuser  <= b.wuser[w_beat];
        axi_wlast  <= (w_beat == b.beats - 1);
      end else begin
        axi_wvalid <= 1'b0;
        axi_wdata  <= 'x;
      end
    end

    // AR
    if (!(axi_arvalid && !axi_arready)) begin
      if (ar_index < rd_bursts.size() && (chance(ar_rate) || check_cycle_one)) begin
        b = rd_bursts[ar_index];
        axi_arvalid <= 1'b1;
        axi_arid    <= b.id;
        axi_araddr  <= b.addr;
        axi_arlen   <= LEN_W'(b.beats - 1);
        axi_arsize  <= 3'(b.size);
        axi_arburst <= 2'(b.kind);
        axi_aruser  <= {b.nosnoop, b.relaxed, b.stream};
      end else begin
        axi_arvalid <= 1'b0;
        axi_araddr  <= 'x;
      end
    end

    // offers of wt and rt
    index = pick_free(POOL_WBURST);
    wt_fe_burst_free_valid <= (index >= 0) && chance(offer_rate);
    wt_fe_burst_free_idx   <= mkc_idx_t'((index >= 0) ? index : 0);
    index = pick_free(POOL_WTAG);
    wt_fe_tag_free_valid   <= (index >= 0) && chance(offer_rate);
    wt_fe_tag_free_idx     <= mkc_idx_t'((index >= 0) ? index : 0);
    index = pick_free(POOL_RBURST);
    rt_fe_burst_free_valid <= (index >= 0) && chance(offer_rate);
    rt_fe_burst_free_idx   <= mkc_idx_t'((index >= 0) ? index : 0);
    index = pick_free(POOL_RTAG);
    rt_fe_tag_free_valid   <= (index >= 0) && chance(offer_rate);
    rt_fe_tag_free_idx     <= mkc_idx_t'((index >= 0) ? index : 0);

    // oe releases in any order, sometimes with err
    if (rd_waiting.size() > 0 && chance(release_rate)) begin
      index = random_offers ? int'(rnd(0, rd_waiting.size() - 1)) : 0;
      oe_fe_rburst_release <= '{
          valid: 1'b1,
          burst: mkc_idx_t'(rd_waiting[index].index),
          err: (random_offers && chance(5))
      };
    end else begin
      oe_fe_rburst_release <= '0;
    end

    // stream states and aborts
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (state_rate == 0) begin
        cu_all_stream_state[s] <= STREAM_NORMAL;
      end else if (chance(state_rate)) begin
        cu_all_stream_state[s] <= chance(70) ? STREAM_NORMAL :
            chance(50) ? STREAM_CONTAINED : STREAM_DRAINING;
      end
      if (chance(5)) begin
        rg_fe_b_late[s] <= ~rg_fe_b_late[s];
      end
    end
    // Most aborts aim at the stream of a burst near acceptance or split, some
    // in runs of consecutive cycles, so that an abort often meets an accept or
    // an op issue in the same cycle.
    if (abort_run > 0) begin
      abort_run--;
      cu_all_abort <= '{valid: 1'b1, stream: abort_run_stream, tag: mkc_idx_t'($urandom)};
    end else if (chance(abort_rate)) begin
      pick = rnd(0, 4);
      abort_stream = mkc_stream_t'(rnd(0, NUM_STREAMS - 1));
      if (pick == 0 && aw_sent.size() > 0) begin
        abort_stream = aw_sent[0].stream;
      end else if (pick == 1 && ar_sent.size() > 0) begin
        abort_stream = ar_sent[0].stream;
      end else if (pick == 2 && wr_split.size() > 0) begin
        abort_stream = wr_split[0].stream;
      end else if (pick == 3 && rd_split.size() > 0) begin
        abort_stream = rd_split[0].stream;
      end
      if (32'(abort_stream) >= NUM_STREAMS) begin
        abort_stream = '0;
      end
      if (pick < 2 && chance(50)) begin
        abort_run        = rnd(1, 6);
        abort_run_stream = abort_stream;
      end
      cu_all_abort <= '{valid: 1'b1, stream: abort_stream, tag: mkc_idx_t'($urandom)};
    end else begin
      cu_all_abort <= '0;
    end

    // write buffer reader, one row per cycle, with error injection into the array
    fp_fe_wbuf_rd_valid <= 1'b0;
    if (readback.size() > 0 && readback[0].cycle <= cycle && chance(read_rate)) begin
      entry = readback[0];
      read.cycle      = cycle + 1 + WBUF_RD_LAT;
      read.tag        = entry.op.tag;
      read.row        = entry.op.rows_checked + read_rows_sent(entry.op);
      read.op         = entry.op;
      read.flip_chunk = -1;
      read.flips      = 0;
      foreach (hook_landed[i]) begin
        if (hook_landed[i].address == read.tag * ROWS + read.row) begin
          read.flip_chunk = hook_landed[i].chunk;
          read.flips      = hook_landed[i].flips;
          hook_reads++;
          hook_landed.delete(i);
          break;
        end
      end
      if (read.flip_chunk < 0 && chance(inject_rate)) begin
        read.flip_chunk = int'(rnd(0, POISON_W - 1));
        read.flips      = chance(60) ? 1 : 2;
        address = read.tag * ROWS + read.row;
        word    = dut.u_wbuf.u_ram.g_behavioral.memory_q[address];
        bit_a   = rnd(0, 71);
        bit_b   = (bit_a + rnd(1, 71)) % 72;
        word[chunk_bit(read.flip_chunk, bit_a)] ^= 1'b1;
        if (read.flips == 2) begin
          word[chunk_bit(read.flip_chunk, bit_b)] ^= 1'b1;
        end
        dut.u_wbuf.u_ram.g_behavioral.memory_q[address] = word;
      end
      fp_fe_wbuf_rd_valid <= 1'b1;
      fp_fe_wbuf_rd_tag   <= mkc_idx_t'(read.tag);
      fp_fe_wbuf_rd_beat  <= read.row[0];
      wbuf_reads.push_back(read);
      if (read.row == ROWS - 1) begin
        void'(readback.pop_front());
      end
    end
  endtask

  // rows of a line op already requested but not yet returned
  function automatic int unsigned read_rows_sent(line_op op);
    int unsigned count;
    count = 0;
    foreach (wbuf_reads[i]) begin
      if (wbuf_reads[i].op == op) begin
        count++;
      end
    end
    return count;
  endfunction

  // bit j of the 72-bit code word of chunk k: data bits first, then check bits
  function automatic int unsigned chunk_bit(int chunk, int unsigned j);
    if (j < 64) begin
      return 64 * chunk + j;
    end
    return DATA_WIDTH + CHECK_W * chunk + (j - 64);
  endfunction

  // PHASES
  function automatic bit all_done();
    return aw_index == wr_bursts.size() && w_burst == wr_bursts.size() && ar_index == rd_bursts.size()
        && aw_sent.size() == 0 && ar_sent.size() == 0 && wr_split.size() == 0 && wline_wait.size() == 0
        && rd_waiting.size() == 0 && rd_split.size() == 0 && readback.size() == 0
        && wbuf_reads.size() == 0 && range_expect.size() == 0;
  endfunction

  // Round 0 has no aborts or stream state changes, so most line ops take tags.
  task automatic set_random_knobs(int unsigned round);
    aw_rate       = rnd(30, 100);
    w_rate        = rnd(40, 100);
    ar_rate       = rnd(30, 100);
    offer_rate    = rnd(50, 100);
    release_rate  = rnd(30, 100);
    free_delay    = rnd(0, 40);
    read_delay    = rnd(0, 30);
    read_rate     = 80;
    abort_rate    = (round == 0) ? 0 : (round == 3) ? 8 : round;
    state_rate    = (round == 0) ? 0 : (round + 1) / 2;
    inject_rate   = 15;
    random_offers = 1'b1;
  endtask

  task automatic set_stream_knobs();
    aw_rate       = 100;
    w_rate        = 100;
    ar_rate       = 100;
    offer_rate    = 100;
    release_rate  = 100;
    free_delay    = 0;
    read_delay    = 0;
    read_rate     = 100;
    abort_rate    = 0;
    state_rate    = 0;
    inject_rate   = 0;
    random_offers = 1'b0;
  endtask

  // Random AW and AR interleaved with the same count of each.
  task automatic add_random_bursts(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      wr_bursts.push_back(make_burst(1'b1, 0));
      rd_bursts.push_back(make_burst(1'b0, 0));
    end
  endtask

  task automatic wait_done(string phase, int unsigned limit);
    last_progress = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - last_progress > limit) begin
        fail($sformatf(
             "%s: no progress for %0d cycles (aw %0d/%0d w %0d ar %0d/%0d split %0d wline %0d rd wait %0d rd split %0d)",
             phase,
             limit,
             aw_index,
             wr_bursts.size(),
             w_burst,
             ar_index,
             rd_bursts.size(),
             wr_split.size(),
             wline_wait.size(),
             rd_waiting.size(),
             rd_split.size()
             ));
        $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
    repeat (4) @(posedge clk);
    // retire bursts whose W is complete
    while (wr_bursts.size() > 0 && w_burst > 0 && aw_index > 0) begin
      void'(wr_bursts.pop_front());
      w_burst--;
      aw_index--;
    end
    while (rd_bursts.size() > 0 && ar_index > 0) begin
      void'(rd_bursts.pop_front());
      ar_index--;
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    wr_bursts.push_back(make_burst(1'b1, 1));
    rd_bursts.push_back(make_burst(1'b0, 2));
    rst_n = 1'b1;
  endtask

  // MAIN LOOP
  // The first edge after reset opens cycle 1, so an AW and an AR waiting
  // then must complete in that cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
      drive_idle();
      in_reset        = 1'b1;
      check_cycle_one = 1'b0;
    end else begin
      cycle++;
      hook_collect();
      monitor();
      if (in_reset) begin
        in_reset        = 1'b0;
        check_cycle_one = (wr_bursts.size() > 0) && (rd_bursts.size() > 0);
      end
      drive();
    end
  end

  initial begin
    int unsigned seed;
    int unsigned bursts;
    int unsigned reset_mid;
    real         w_rate_measured;
    real         rd_rate_measured;

    seed = 1;
    bursts = 400;
    reset_mid = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("reset_mid=%d", reset_mid));
    void'($urandom(seed));

    pool_size[POOL_WBURST] = NUM_WR_TRACKERS;
    pool_size[POOL_WTAG]   = NUM_WR_TRACKERS;
    pool_size[POOL_RBURST] = NUM_RD_TRACKERS;
    pool_size[POOL_RTAG]   = NUM_RD_TRACKERS;
    cycle    = 0;
    errors   = 0;
    w_first  = -1;
    rd_first = -1;
    set_stream_knobs();
    clear_model();
    $display("frontend: DATA_WIDTH %0d, %0d write and %0d read trackers, %0d streams, seed %0d",
             DATA_WIDTH, NUM_WR_TRACKERS, NUM_RD_TRACKERS, NUM_STREAMS, seed);

    apply_reset(3);
    wait_done("first cycle", 2000);

    // full-line write stream
    w_first = -1;
    w_count = 0;
    for (int unsigned i = 0; i < 256; i++) begin
      wr_bursts.push_back(make_burst(1'b1, 1));
    end
    wait_done("write stream", 2000);
    w_rate_measured = real'(w_count) / real'(w_last - w_first + 1);
    $display("RESULT w_beats_per_cycle %0.3f", w_rate_measured);

    // eight-line read stream
    rd_first = -1;
    rd_count = 0;
    for (int unsigned i = 0; i < 64; i++) begin
      rd_bursts.push_back(make_burst(1'b0, 2));
    end
    wait_done("read stream", 2000);
    rd_rate_measured = real'(rd_count) / real'(rd_last - rd_first + 1);
    $display("RESULT rd_ops_per_cycle %0.3f", rd_rate_measured);
    if (NUM_WR_TRACKERS >= 32 && w_rate_measured < 0.95) begin
      fail($sformatf("W path took %0.3f beats per cycle, below 0.95", w_rate_measured));
    end
    if (NUM_RD_TRACKERS >= 32 && rd_rate_measured < 0.95) begin
      fail($sformatf("read splitter gave %0.3f ops per cycle, below 0.95", rd_rate_measured));
    end

    // error injection hook, one and two bits in data and check bits of each row
    hook_sec   = 0;
    hook_ded   = 0;
    hook_reads = 0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned flips = 1; flips <= 2; flips++) begin
        for (int unsigned check_bits = 0; check_bits < 2; check_bits++) begin
          hook_case(row, int'(rnd(0, POISON_W - 1)), flips, check_bits[0]);
        end
      end
    end
    $display("RESULT injection_hook flips %0d reads %0d sec %0d ded %0d", hook_seen, hook_reads,
             hook_sec, hook_ded);
    if (hook_seen != 4 * ROWS || hook_reads != 4 * ROWS || hook_armed.size() != 0
        || hook_landed.size() != 0) begin
      fail($sformatf(
           "injection hook: %0d flips applied and %0d read back, expected %0d",
           hook_seen,
           hook_reads,
           4 * ROWS
           ));
    end
    if (hook_sec == 0 || hook_ded == 0) begin
      fail("injection hook: no single-bit or no double-bit error seen in a strobed chunk");
    end

    // random traffic in four knob settings
    for (int unsigned round = 0; round < 4; round++) begin
      set_random_knobs(round);
      add_random_bursts(bursts / 4);
      if (reset_mid != 0 && round == 2) begin
        repeat (rnd(200, 600)) @(posedge clk);
        apply_reset(rnd(1, 5));
        set_random_knobs(round);
        add_random_bursts(bursts / 4);
      end
      wait_done($sformatf("random round %0d", round), 5000);
    end

    // nothing left over
    set_stream_knobs();
    repeat (20) @(posedge clk);
    if (fe_cu_stream_busy != '0) begin
      fail($sformatf("stream busy %h after all traffic", fe_cu_stream_busy));
    end

    $display("RESULT aborts_at_accept %0d aborts_at_issue %0d", abort_at_accept, abort_at_issue);
    $display(
        "RESULT wr_ops %0d/%0d rd_ops %0d/%0d (tagged/untagged) rows_read %0d sec %0d ded %0d poison %0d range %0d",
        tagged_wr, untagged_wr, tagged_rd, untagged_rd, rows_read, sec_seen, ded_seen, poison_seen,
        range_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
