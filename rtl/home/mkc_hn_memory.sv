// Home memory port: AXI4 master with the tracker as ID, one line per burst.
module mkc_hn_memory
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI WRITE ADDRESS
  output logic                  mem_awvalid,
  input  logic                  mem_awready,
  output logic [MEM_ID_W-1:0]   mem_awid,
  output logic [MEM_ADDR_W-1:0] mem_awaddr,
  output logic [MEM_LEN_W-1:0]  mem_awlen,
  output logic [2:0]            mem_awsize,
  output logic [1:0]            mem_awburst,

  // AXI WRITE DATA
  output logic                  mem_wvalid,
  input  logic                  mem_wready,
  output logic [DATA_WIDTH-1:0] mem_wdata,
  output logic [STRB_W-1:0]     mem_wstrb,
  output logic                  mem_wlast,
  output logic [POISON_W-1:0]   mem_wuser,  // poison per 8 bytes

  // AXI WRITE RESPONSE
  input  logic                  mem_bvalid,
  output logic                  mem_bready,
  input  logic [MEM_ID_W-1:0]   mem_bid,
  input  logic [1:0]            mem_bresp,

  // AXI READ ADDRESS
  output logic                  mem_arvalid,
  input  logic                  mem_arready,
  output logic [MEM_ID_W-1:0]   mem_arid,
  output logic [MEM_ADDR_W-1:0] mem_araddr,
  output logic [MEM_LEN_W-1:0]  mem_arlen,
  output logic [2:0]            mem_arsize,
  output logic [1:0]            mem_arburst,

  // AXI READ DATA
  input  logic                  mem_rvalid,
  output logic                  mem_rready,
  input  logic [MEM_ID_W-1:0]   mem_rid,
  input  logic [DATA_WIDTH-1:0] mem_rdata,
  input  logic [1:0]            mem_rresp,
  input  logic                  mem_rlast,
  input  logic [POISON_W-1:0]   mem_ruser,

  // TRACKERS
  input  mkc_hn_mem_command_t   tk_mem_command_q,
  output logic                  mem_tk_ready,
  output mkc_hn_mem_done_t      mem_tk_read_done,
  output mkc_hn_mem_done_t      mem_tk_write_done,

  // R BEATS TO THE DATA BUFFER AND EGRESS
  output mkc_hn_mem_beat_t      mem_all_r_q,
  output logic [DATA_WIDTH-1:0] mem_all_r_data_q,
  output logic [POISON_W-1:0]   mem_all_r_poison_q,

  // DATA BUFFER READS
  output mkc_hn_dbuf_read_t     mem_dt_read,
  input  logic                  dt_mem_read_ready,
  input  mkc_hn_dbuf_response_t dt_mem_response_q,
  input  logic [DATA_WIDTH-1:0] dt_mem_data_q,
  input  logic [STRB_W-1:0]     dt_mem_mask_q,
  input  logic [POISON_W-1:0]   dt_mem_poison_q,

  // ERRORS
  output mkc_hn_err_event_t     mem_rg_err [MEM_ERR_PORTS]
);

  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;
  localparam int unsigned NUM_TRACKERS = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int unsigned FLAT_W = $clog2(NUM_TRACKERS);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned W_SLOTS = 4;  // W register, the queue behind it and reads in flight
  localparam int unsigned W_SLOT_W = $clog2(W_SLOTS + 1);
  localparam int unsigned AW_AHEAD_W = $clog2(QUEUE_DEPTH + W_SLOTS + 2);
  localparam int unsigned CHUNK_BYTES = 8;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(DATA_WIDTH / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [MEM_LEN_W-1:0] BURST_LEN = MEM_LEN_W'(ROWS - 1);
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned ERR_R = 0;
  localparam int unsigned ERR_B = 1;

  // queued burst, read or write
  typedef struct packed {
    mkc_hn_tracker_t   id;
    mkc_line_addr_t    line_addr;
    mkc_hn_dbuf_line_e line;
    logic              merge;
    logic              partial;
  } mkc_hn_mem_burst_t;

  // write whose AW has gone out and whose rows are still to be read
  typedef struct packed {
    mkc_hn_tracker_t   id;
    mkc_hn_dbuf_line_e line;
    logic              merge;
    logic              partial;
  } mkc_hn_mem_wread_t;

  typedef struct packed {
    logic strobe_mask;  // WSTRB and WUSER from the byte mask
    logic last;
  } mkc_hn_mem_wtag_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_W-1:0]     strobe;
    logic [POISON_W-1:0]   user;
    logic                  last;
  } mkc_hn_mem_wbeat_t;

  function automatic mkc_fab_status_e response_status(logic [1:0] response);
    case (response)
      RESP_SLVERR: return FAB_DATA_ERR;
      RESP_DECERR: return FAB_NONDATA_ERR;
      default:     return FAB_OK;
    endcase
  endfunction

  function automatic mkc_fab_status_e worse(mkc_fab_status_e first, mkc_fab_status_e second);
    if (first == FAB_NONDATA_ERR || second == FAB_NONDATA_ERR) begin
      return FAB_NONDATA_ERR;
    end
    if (first == FAB_DATA_ERR || second == FAB_DATA_ERR) begin
      return FAB_DATA_ERR;
    end
    return FAB_OK;
  endfunction

  function automatic logic known(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < HOME_TRACKERS;
      HN_KIND_IO_WRITE: return int'(id.index) < IO_WRITE_TRACKERS;
      HN_KIND_EVICT:    return int'(id.index) < EVICT_TRACKERS;
      default:          return 1'b0;
    endcase
  endfunction

  function automatic logic [FLAT_W-1:0] flat(mkc_hn_tracker_t id);
    return FLAT_W'(mkc_hn_flat(id, HOME_TRACKERS, IO_WRITE_TRACKERS));
  endfunction

  function automatic mkc_hn_err_event_t stray_event();
    mkc_hn_err_event_t record;
    record       = '0;
    record.valid = 1'b1;
    record.kind  = ERR_PROTOCOL;
    record.port  = MEMORY_PORT;
    return record;
  endfunction

  // COMMAND INTAKE
  mkc_hn_mem_burst_t command;
  logic              read_command;
  logic              write_command;
  logic              read_queue_ready;
  logic              write_queue_ready;

  assign command.id        = tk_mem_command_q.id;
  assign command.line_addr = tk_mem_command_q.line_addr;
  assign command.line      = tk_mem_command_q.line;
  assign command.merge     = tk_mem_command_q.merge;
  assign command.partial   = tk_mem_command_q.partial;
  assign read_command      = tk_mem_command_q.valid & ~tk_mem_command_q.write;
  assign write_command     = tk_mem_command_q.valid & tk_mem_command_q.write;
  assign mem_tk_ready      = tk_mem_command_q.write ? write_queue_ready : read_queue_ready;

  // READ ADDRESS
  // The queue is bypassed when empty, so a read reaches AR in the cycle after it is taken.
  logic              arvalid_q;
  mkc_hn_mem_burst_t ar_q;
  logic              ar_free;
  logic              read_queue_valid;
  mkc_hn_mem_burst_t read_queue_head;
  logic              read_bypass;

  assign ar_free     = ~arvalid_q | mem_arready;
  assign read_bypass = ~read_queue_valid & ar_free;

  mkc_fifo #(
    .WIDTH ($bits(mkc_hn_mem_burst_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_read_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (read_command & ~read_bypass),
    .in_ready  (read_queue_ready),
    .in_data   (command),
    .out_valid (read_queue_valid),
    .out_ready (ar_free),
    .out_data  (read_queue_head),
    .level     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_free) begin
      arvalid_q <= read_queue_valid | read_command;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_free && (read_queue_valid || read_command)) begin
      ar_q <= read_queue_valid ? read_queue_head : command;
    end
  end

  assign mem_arvalid = arvalid_q;
  assign mem_arid    = ar_q.id;
  assign mem_araddr  = {ar_q.line_addr, OFFSET_W'(0)};
  assign mem_arlen   = BURST_LEN;
  assign mem_arsize  = BEAT_SIZE;
  assign mem_arburst = BURST_INCR;

  // WRITE ADDRESS
  // A write leaves AW only with room to remember its row reads, which keeps W in AW order.
  logic              awvalid_q;
  mkc_hn_mem_burst_t aw_q;
  logic              aw_free;
  logic              aw_load;
  logic              write_queue_valid;
  mkc_hn_mem_burst_t write_queue_head;
  logic              write_bypass;
  logic              wread_ready;
  mkc_hn_mem_burst_t aw_next;
  mkc_hn_mem_wread_t wread_next;

  assign aw_free      = (~awvalid_q | mem_awready) & wread_ready;
  assign write_bypass = ~write_queue_valid & aw_free;
  assign aw_load      = aw_free & (write_queue_valid | write_command);
  assign aw_next      = write_queue_valid ? write_queue_head : command;

  mkc_fifo #(
    .WIDTH ($bits(mkc_hn_mem_burst_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_write_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (write_command & ~write_bypass),
    .in_ready  (write_queue_ready),
    .in_data   (command),
    .out_valid (write_queue_valid),
    .out_ready (aw_free),
    .out_data  (write_queue_head),
    .level     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (mem_awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q <= aw_next;
    end
  end

  assign mem_awvalid = awvalid_q;
  assign mem_awid    = aw_q.id;
  assign mem_awaddr  = {aw_q.line_addr, OFFSET_W'(0)};
  assign mem_awlen   = BURST_LEN;
  assign mem_awsize  = BEAT_SIZE;
  assign mem_awburst = BURST_INCR;

  // W ROW READS
  // Row reads are issued against W slots, so every response finds room behind the W register.
  logic                wread_valid;
  mkc_hn_mem_wread_t   wread_head;
  logic                wread_beat_q;
  logic                wread_last;
  logic                wread_issue;
  logic [W_SLOT_W-1:0] w_used_q;
  logic                w_sent;

  assign wread_next.id      = aw_next.id;
  assign wread_next.line    = aw_next.line;
  assign wread_next.merge   = aw_next.merge;
  assign wread_next.partial = aw_next.partial;

  mkc_fifo #(
    .WIDTH ($bits(mkc_hn_mem_wread_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_wread_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (aw_load),
    .in_ready  (wread_ready),
    .in_data   (wread_next),
    .out_valid (wread_valid),
    .out_ready (wread_issue & wread_last),
    .out_data  (wread_head),
    .level     ()
  );

  assign wread_last = (ROWS == 1) | wread_beat_q;

  always_comb begin
    mem_dt_read       = '0;
    mem_dt_read.valid = wread_valid & (w_used_q != W_SLOT_W'(W_SLOTS));
    mem_dt_read.id    = wread_head.id;
    mem_dt_read.line  = wread_head.line;
    mem_dt_read.merge = wread_head.merge;
    mem_dt_read.beat  = wread_beat_q;
  end

  assign wread_issue = mem_dt_read.valid & dt_mem_read_ready;
  assign w_sent      = mem_wvalid & mem_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wread_beat_q <= 1'b0;
      w_used_q     <= '0;
    end else begin
      if (wread_issue) begin
        wread_beat_q <= ~wread_last;
      end
      if (wread_issue != w_sent) begin
        w_used_q <= wread_issue ? w_used_q + 1'b1 : w_used_q - 1'b1;
      end
    end
  end

  // W BEATS
  mkc_hn_mem_wtag_t  wtag_next;
  mkc_hn_mem_wtag_t  wtag;
  mkc_hn_mem_wbeat_t response_beat;
  logic              response_valid;

  assign wtag_next.strobe_mask = wread_head.partial & ~wread_head.merge;
  assign wtag_next.last        = wread_last;
  assign response_valid        = dt_mem_response_q.valid;

  mkc_fifo #(
    .WIDTH ($bits(mkc_hn_mem_wtag_t)),
    .DEPTH (W_SLOTS)
  ) u_wtag_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (wread_issue),
    .in_ready  (),
    .in_data   (wtag_next),
    .out_valid (),
    .out_ready (response_valid),
    .out_data  (wtag),
    .level     ()
  );

  // With WSTRB from the mask, a chunk with no strobed byte carries no poison.
  always_comb begin
    response_beat.data = dt_mem_data_q;
    response_beat.last = wtag.last;
    if (wtag.strobe_mask) begin
      response_beat.strobe = dt_mem_mask_q;
      for (int unsigned k = 0; k < POISON_W; k++) begin
        response_beat.user[k] = dt_mem_poison_q[k] & (|dt_mem_mask_q[k*CHUNK_BYTES+:CHUNK_BYTES]);
      end
    end else begin
      response_beat.strobe = '1;
      response_beat.user   = dt_mem_poison_q;
    end
  end

  logic              wvalid_q;
  logic              aw_taken;
  mkc_hn_mem_wbeat_t w_q;
  logic              w_free;
  logic              wbeat_valid;
  mkc_hn_mem_wbeat_t wbeat_head;

  assign w_free = ~wvalid_q | w_sent;

  mkc_fifo #(
    .WIDTH ($bits(mkc_hn_mem_wbeat_t)),
    .DEPTH (W_SLOTS - 1)
  ) u_wbeat_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (response_valid & ~(~wbeat_valid & w_free)),
    .in_ready  (),
    .in_data   (response_beat),
    .out_valid (wbeat_valid),
    .out_ready (w_free),
    .out_data  (wbeat_head),
    .level     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (w_free) begin
      wvalid_q <= wbeat_valid | response_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_free && (wbeat_valid || response_valid)) begin
      w_q <= wbeat_valid ? wbeat_head : response_beat;
    end
  end

  assign mem_wvalid = wvalid_q & aw_taken;
  assign mem_wdata  = w_q.data;
  assign mem_wstrb  = w_q.strobe;
  assign mem_wlast  = w_q.last;
  assign mem_wuser  = w_q.user;

  // RESPONSE READY
  // R and B are always taken once out of reset, because an R beat is written straight into the
  // data buffer and a B only ends its tracker's burst.
  logic rready_q;
  logic bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      bready_q <= 1'b1;
    end
  end

  assign mem_rready = rready_q;
  assign mem_bready = bready_q;

  // OUTSTANDING BURSTS
  logic [NUM_TRACKERS-1:0] read_busy_q;
  logic [NUM_TRACKERS-1:0] write_busy_q;
  mkc_hn_tracker_t         r_id;
  mkc_hn_tracker_t         b_id;
  logic                    r_take;
  logic                    b_take;
  logic                    r_expected;
  logic                    b_expected;
  logic                    ar_sent;
  logic                    aw_sent;
  mkc_fab_status_e         r_status;

  assign r_id       = mkc_hn_tracker_t'(mem_rid);
  assign b_id       = mkc_hn_tracker_t'(mem_bid);
  assign r_take     = mem_rvalid & rready_q;
  assign b_take     = mem_bvalid & bready_q;
  assign r_expected = known(r_id) && read_busy_q[flat(r_id)];
  assign b_expected = known(b_id) && write_busy_q[flat(b_id)];
  assign ar_sent    = arvalid_q & mem_arready;
  assign aw_sent    = awvalid_q & mem_awready;
  assign r_status   = response_status(mem_rresp);

  // W AFTER ITS AW
  // A beat waits in the W register until its burst's AW has been taken, so a slave that
  // holds AWREADY low never sees the data ahead of the address.
  logic [AW_AHEAD_W-1:0] aw_ahead_q;  // AWs taken whose W burst is not done

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_sent != (w_sent && mem_wlast)) begin
      aw_ahead_q <= aw_sent ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  assign aw_taken = (aw_ahead_q != '0);

  // A tracker has one burst at a time, so a burst cannot end in the cycle its successor starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      if (r_take && r_expected && mem_rlast) begin
        read_busy_q[flat(r_id)] <= 1'b0;
      end
      if (ar_sent) begin
        read_busy_q[flat(ar_q.id)] <= 1'b1;
      end
      if (b_take && b_expected) begin
        write_busy_q[flat(b_id)] <= 1'b0;
      end
      if (aw_sent) begin
        write_busy_q[flat(aw_q.id)] <= 1'b1;
      end
    end
  end

  // BEATS OF A BURST
  // At 256 bits the first beat's status waits per tracker for the last one.
  logic            r_beat;
  mkc_fab_status_e r_first_status;

  if (ROWS > 1) begin : g_two_beats
    logic [NUM_TRACKERS-1:0] first_seen_q;
    mkc_fab_status_e         first_status_q[NUM_TRACKERS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_seen_q <= '0;
      end else if (r_take && r_expected) begin
        first_seen_q[flat(r_id)] <= ~mem_rlast;
      end
    end

    always_ff @(posedge clk) begin
      if (r_take && r_expected && !mem_rlast) begin
        first_status_q[flat(r_id)] <= r_status;
      end
    end

    assign r_beat         = first_seen_q[flat(r_id)];
    assign r_first_status = r_beat ? first_status_q[flat(r_id)] : FAB_OK;
  end else begin : g_one_beat
    assign r_beat         = 1'b0;
    assign r_first_status = FAB_OK;
  end

  // READ DATA AND DONE EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_all_r_q       <= '0;
      mem_tk_read_done  <= '0;
      mem_tk_write_done <= '0;
    end else begin
      mem_all_r_q.valid       <= r_take & r_expected;
      mem_tk_read_done.valid  <= r_take & r_expected & mem_rlast;
      mem_tk_write_done.valid <= b_take & b_expected;
      if (r_take) begin
        mem_all_r_q.id          <= r_id;
        mem_all_r_q.beat        <= r_beat;
        mem_all_r_q.last        <= mem_rlast;
        mem_all_r_q.status      <= r_status;
        mem_tk_read_done.id     <= r_id;
        mem_tk_read_done.status <= worse(r_first_status, r_status);
      end
      if (b_take) begin
        mem_tk_write_done.id     <= b_id;
        mem_tk_write_done.status <= response_status(mem_bresp);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      mem_all_r_data_q   <= mem_rdata;
      mem_all_r_poison_q <= mem_ruser;
    end
  end

  // STRAY RESPONSES
  // An R or B whose ID has no burst outstanding is dropped and logged.
  mkc_hn_err_event_t error_q[MEM_ERR_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q[ERR_R] <= '0;
      error_q[ERR_B] <= '0;
    end else begin
      error_q[ERR_R]       <= stray_event();
      error_q[ERR_R].valid <= r_take & ~r_expected;
      error_q[ERR_B]       <= stray_event();
      error_q[ERR_B].valid <= b_take & ~b_expected;
    end
  end

  assign mem_rg_err = error_q;

  // UNUSED
  // Read bursts carry no row fields, and W beats follow the order of the row reads.
  logic unused_bits;
  assign unused_bits = ^{ar_q.line, ar_q.merge, ar_q.partial, aw_q.line, aw_q.merge,
                         aw_q.partial, dt_mem_response_q.id, dt_mem_response_q.beat,
                         dt_mem_response_q.uncorrectable};

endmodule
