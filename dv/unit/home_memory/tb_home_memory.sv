// Memory port test with tracker stand-ins, the data buffer and an AXI slave model.
module tb_home_memory
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8
);

  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int ROWS = LINE_BITS / DATA_WIDTH;
  localparam int LINE_POOL = 48;

  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [STRB_W-1:0] mask_t;
  typedef logic [POISON_W-1:0] chunks_t;

  typedef enum int {
    WRITE_FULL,
    WRITE_PARTIAL,
    WRITE_MERGE,
    WRITE_OLD,
    WRITE_HOME
  } write_kind_e;

  typedef struct {
    data_t   data;
    mask_t   strobe;
    chunks_t user;
  } wbeat_t;

  typedef struct {
    mkc_hn_tracker_t id;
    int              line;
    int              beats_left;
    int              beat;
    int              ready_cycle;
  } burst_t;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  mem_awvalid;
  logic                  mem_awready;
  logic [MEM_ID_W-1:0]   mem_awid;
  logic [MEM_ADDR_W-1:0] mem_awaddr;
  logic [MEM_LEN_W-1:0]  mem_awlen;
  logic [2:0]            mem_awsize;
  logic [1:0]            mem_awburst;
  logic                  mem_wvalid;
  logic                  mem_wready;
  data_t                 mem_wdata;
  mask_t                 mem_wstrb;
  logic                  mem_wlast;
  chunks_t               mem_wuser;
  logic                  mem_bvalid;
  logic                  mem_bready;
  logic [MEM_ID_W-1:0]   mem_bid;
  logic [1:0]            mem_bresp;
  logic                  mem_arvalid;
  logic                  mem_arready;
  logic [MEM_ID_W-1:0]   mem_arid;
  logic [MEM_ADDR_W-1:0] mem_araddr;
  logic [MEM_LEN_W-1:0]  mem_arlen;
  logic [2:0]            mem_arsize;
  logic [1:0]            mem_arburst;
  logic                  mem_rvalid;
  logic                  mem_rready;
  logic [MEM_ID_W-1:0]   mem_rid;
  data_t                 mem_rdata;
  logic [1:0]            mem_rresp;
  logic                  mem_rlast;
  chunks_t               mem_ruser;
  mkc_hn_mem_command_t   tk_mem_command_q;
  logic                  mem_tk_ready;
  mkc_hn_mem_done_t      mem_tk_read_done;
  mkc_hn_mem_done_t      mem_tk_write_done;
  mkc_hn_mem_beat_t      mem_all_r_q;
  data_t                 mem_all_r_data_q;
  chunks_t               mem_all_r_poison_q;
  mkc_hn_dbuf_read_t     mem_dt_read;
  logic                  dt_mem_read_ready;
  mkc_hn_dbuf_response_t dt_mem_response_q;
  data_t                 dt_mem_data_q;
  mask_t                 dt_mem_mask_q;
  chunks_t               dt_mem_poison_q;
  mkc_hn_err_event_t     mem_rg_err [MEM_ERR_PORTS];
  mkc_hn_dbuf_write_t    in_dt_write;
  data_t                 in_dt_write_data;
  mask_t                 in_dt_write_mask;
  chunks_t               in_dt_write_poison;
  logic                  dt_in_write_ready;
  mkc_hn_dbuf_written_t  dt_all_written;
  mkc_hn_dbuf_read_t     eg_dt_read;
  logic                  dt_eg_read_ready;
  mkc_hn_dbuf_response_t dt_eg_response_q;
  data_t                 dt_eg_data_q;
  chunks_t               dt_eg_poison_q;
  mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS];

  mkc_hn_memory #(
    .DATA_WIDTH        (DATA_WIDTH),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .mem_awvalid        (mem_awvalid),
    .mem_awready        (mem_awready),
    .mem_awid           (mem_awid),
    .mem_awaddr         (mem_awaddr),
    .mem_awlen          (mem_awlen),
    .mem_awsize         (mem_awsize),
    .mem_awburst        (mem_awburst),
    .mem_wvalid         (mem_wvalid),
    .mem_wready         (mem_wready),
    .mem_wdata          (mem_wdata),
    .mem_wstrb          (mem_wstrb),
    .mem_wlast          (mem_wlast),
    .mem_wuser          (mem_wuser),
    .mem_bvalid         (mem_bvalid),
    .mem_bready         (mem_bready),
    .mem_bid            (mem_bid),
    .mem_bresp          (mem_bresp),
    .mem_arvalid        (mem_arvalid),
    .mem_arready        (mem_arready),
    .mem_arid           (mem_arid),
    .mem_araddr         (mem_araddr),
    .mem_arlen          (mem_arlen),
    .mem_arsize         (mem_arsize),
    .mem_arburst        (mem_arburst),
    .mem_rvalid         (mem_rvalid),
    .mem_rready         (mem_rready),
    .mem_rid            (mem_rid),
    .mem_rdata          (mem_rdata),
    .mem_rresp          (mem_rresp),
    .mem_rlast          (mem_rlast),
    .mem_ruser          (mem_ruser),
    .tk_mem_command_q   (tk_mem_command_q),
    .mem_tk_ready       (mem_tk_ready),
    .mem_tk_read_done   (mem_tk_read_done),
    .mem_tk_write_done  (mem_tk_write_done),
    .mem_all_r_q        (mem_all_r_q),
    .mem_all_r_data_q   (mem_all_r_data_q),
    .mem_all_r_poison_q (mem_all_r_poison_q),
    .mem_dt_read        (mem_dt_read),
    .dt_mem_read_ready  (dt_mem_read_ready),
    .dt_mem_response_q  (dt_mem_response_q),
    .dt_mem_data_q      (dt_mem_data_q),
    .dt_mem_mask_q      (dt_mem_mask_q),
    .dt_mem_poison_q    (dt_mem_poison_q),
    .mem_rg_err         (mem_rg_err)
  );

  mkc_hn_data #(
    .DATA_WIDTH        (DATA_WIDTH),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_data (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_dt_write        (in_dt_write),
    .in_dt_write_data   (in_dt_write_data),
    .in_dt_write_mask   (in_dt_write_mask),
    .in_dt_write_poison (in_dt_write_poison),
    .dt_in_write_ready  (dt_in_write_ready),
    .mem_all_r_q        (mem_all_r_q),
    .mem_all_r_data_q   (mem_all_r_data_q),
    .mem_all_r_poison_q (mem_all_r_poison_q),
    .dt_all_written     (dt_all_written),
    .eg_dt_read         (eg_dt_read),
    .dt_eg_read_ready   (dt_eg_read_ready),
    .dt_eg_response_q   (dt_eg_response_q),
    .dt_eg_data_q       (dt_eg_data_q),
    .dt_eg_poison_q     (dt_eg_poison_q),
    .mem_dt_read        (mem_dt_read),
    .dt_mem_read_ready  (dt_mem_read_ready),
    .dt_mem_response_q  (dt_mem_response_q),
    .dt_mem_data_q      (dt_mem_data_q),
    .dt_mem_mask_q      (dt_mem_mask_q),
    .dt_mem_poison_q    (dt_mem_poison_q),
    .dt_rg_err          (dt_rg_err)
  );

  assign eg_dt_read = '0;

  // SETTINGS
  int cycles = 20000;
  int ready_percent = 70;     // AR, AW and W ready
  int response_percent = 50;  // R beat or B offered in a cycle
  int error_percent = 5;
  int stray_percent = 0;
  int reset_period = 0;
  int command_percent = 40;

  // STATE
  // Tracker stand-ins, keyed by kind * 128 + index: 0 idle, 1 rows being written, 2 command out.
  int                  tracker_state[int];
  int                  tracker_line[int];
  bit                  tracker_write[int];
  wbeat_t              expected_w[int][$];
  mkc_fab_status_e     worst_status[int];
  bit                  line_busy[int];
  mkc_hn_mem_command_t commands[$];
  mkc_hn_dbuf_write_t  row_writes[$];
  data_t               row_data[$];
  mask_t               row_mask[$];
  chunks_t             row_poison[$];
  int                  rows_left[int];
  // slave
  data_t               memory_data[int];
  chunks_t             memory_poison[int];
  burst_t              reads[$];
  burst_t              writes[$];     // AW taken, W not complete, in AW order
  burst_t              responses[$];  // B waiting to be sent
  wbeat_t              w_beats[$];    // W taken before its AW
  bit                  w_lasts[$];
  // expectations for the cycle after a response is taken
  bit                  expect_beat;
  mkc_hn_mem_beat_t    beat_expected;
  data_t               beat_data;
  chunks_t             beat_poison;
  bit                  expect_read_done;
  mkc_fab_status_e     read_done_status;
  bit                  expect_write_done;
  mkc_hn_mem_done_t    write_done_expected;
  bit                  expect_stray[2];
  int                  cycle = 0;
  int                  failures = 0;
  bit                  running = 1'b1;
  int                  reads_done = 0;
  int                  writes_done = 0;
  int                  strays = 0;
  int                  resets_done = 0;
  int                  reset_left = 0;
  int                  strays_asked = 0;
  bit                  ready_check = 1'b0;  // R and B ready from the second edge after reset

  function automatic void fail(string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    failures++;
  endfunction

  function automatic int key_of(mkc_hn_tracker_t id);
    return int'(id.kind) * 128 + int'(id.index);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int w = 0; w < DATA_WIDTH / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic chunks_t random_poison();
    return ($urandom_range(5) == 0) ? chunks_t'($urandom()) : '0;
  endfunction

  function automatic mask_t random_mask();
    mask_t value;
    for (int w = 0; w < STRB_W / 8; w++) begin
      case ($urandom_range(
          3
      ))
        0: value[w*8+:8] = 8'hFF;
        1: value[w*8+:8] = 8'h00;
        default: value[w*8+:8] = 8'($urandom());
      endcase
    end
    return value;
  endfunction

  function automatic mkc_fab_status_e status_of(logic [1:0] response);
    return (response == 2'b10) ? FAB_DATA_ERR : (response == 2'b11) ? FAB_NONDATA_ERR : FAB_OK;
  endfunction

  function automatic mkc_fab_status_e worse(mkc_fab_status_e first, mkc_fab_status_e second);
    if (first == FAB_NONDATA_ERR || second == FAB_NONDATA_ERR) return FAB_NONDATA_ERR;
    if (first == FAB_DATA_ERR || second == FAB_DATA_ERR) return FAB_DATA_ERR;
    return FAB_OK;
  endfunction

  function automatic logic [1:0] random_response();
    if ($urandom_range(99) >= error_percent) return 2'($urandom_range(1));
    return 2'(2 + $urandom_range(1));
  endfunction

  function automatic int memory_key(int line, int beat);
    return line * 2 + beat;
  endfunction

  function automatic void touch(int line, int beat);
    if (!memory_data.exists(memory_key(line, beat))) begin
      memory_data[memory_key(line, beat)]   = random_data();
      memory_poison[memory_key(line, beat)] = '0;
    end
  endfunction

  // TRACKER STAND-INS
  function automatic bit pick_idle(output mkc_hn_tracker_t id, output int line);
    int pick = $urandom_range(3);
    id.kind = (pick < 2) ? HN_KIND_HOME : (pick == 2) ? HN_KIND_IO_WRITE : HN_KIND_EVICT;
    case (id.kind)
      HN_KIND_HOME:     id.index = mkc_hn_index_t'($urandom_range(HOME_TRACKERS - 1));
      HN_KIND_IO_WRITE: id.index = mkc_hn_index_t'($urandom_range(IO_WRITE_TRACKERS - 1));
      default:          id.index = mkc_hn_index_t'($urandom_range(EVICT_TRACKERS - 1));
    endcase
    line = 16 + $urandom_range(LINE_POOL - 1);
    if (tracker_state.exists(key_of(id)) && tracker_state[key_of(id)] != 0) return 1'b0;
    if (line_busy.exists(line)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void queue_row(mkc_hn_tracker_t id, mkc_hn_dbuf_line_e line, int beat,
                                    data_t data, mask_t mask, chunks_t poison);
    mkc_hn_dbuf_write_t write = '0;
    write.valid  = 1'b1;
    write.id     = id;
    write.line   = line;
    write.beat   = 1'(beat);
    write.last   = (beat == ROWS - 1);
    write.source = DATA_SRC_IO_WRITE;
    row_writes.push_back(write);
    row_data.push_back(data);
    row_mask.push_back(mask);
    row_poison.push_back(poison);
    rows_left[key_of(id)]++;
  endfunction

  // A write fills its rows in the data buffer first and expects W from the rules of bridge
  // writes and write-backs.
  function automatic void start_write(mkc_hn_tracker_t id, int line);
    mkc_hn_mem_command_t command = '0;
    write_kind_e         kind;
    wbeat_t              beat;
    int                  key = key_of(id);
    if (id.kind == HN_KIND_IO_WRITE) kind = write_kind_e'($urandom_range(3));
    else kind = WRITE_HOME;
    command.valid     = 1'b1;
    command.id        = id;
    command.write     = 1'b1;
    command.line_addr = mkc_line_addr_t'(line);
    command.line      = (kind == WRITE_OLD) ? DBUF_OLD : DBUF_OWN;
    command.merge     = (kind == WRITE_MERGE);
    command.partial   = (kind == WRITE_PARTIAL || kind == WRITE_MERGE);
    rows_left[key]    = 0;
    expected_w[key].delete();
    for (int b = 0; b < ROWS; b++) begin
      data_t   new_data = random_data();
      data_t   old_data = random_data();
      chunks_t new_poison = random_poison();
      chunks_t old_poison = random_poison();
      mask_t   mask = (kind == WRITE_PARTIAL || kind == WRITE_MERGE) ? random_mask() : '1;
      queue_row(id, (kind == WRITE_OLD) ? DBUF_OLD : DBUF_OWN, b,
                (kind == WRITE_OLD) ? old_data : new_data, mask,
                (kind == WRITE_OLD) ? old_poison : new_poison);
      if (kind == WRITE_MERGE) queue_row(id, DBUF_OLD, b, old_data, '1, old_poison);
      beat.strobe = '1;
      case (kind)
        WRITE_PARTIAL: begin
          beat.data   = new_data;
          beat.strobe = mask;
          for (int k = 0; k < POISON_W; k++) beat.user[k] = new_poison[k] && (|mask[k*8+:8]);
        end
        WRITE_MERGE: begin
          for (int i = 0; i < STRB_W; i++) begin
            beat.data[i*8+:8] = mask[i] ? new_data[i*8+:8] : old_data[i*8+:8];
          end
          for (int k = 0; k < POISON_W; k++) begin
            beat.user[k] = (new_poison[k] && (|mask[k*8+:8])) ||
                (old_poison[k] && !(&mask[k*8+:8]));
          end
        end
        WRITE_OLD: begin
          beat.data = old_data;
          beat.user = old_poison;
        end
        default: begin
          beat.data = new_data;
          beat.user = new_poison;
        end
      endcase
      expected_w[key].push_back(beat);
    end
    tracker_state[key] = 1;
    tracker_line[key]  = line;
    tracker_write[key] = 1'b1;
    line_busy[line]    = 1'b1;
    commands.push_back(command);
  endfunction

  function automatic void start_read(mkc_hn_tracker_t id, int line);
    mkc_hn_mem_command_t command = '0;
    int                  key = key_of(id);
    command.valid      = 1'b1;
    command.id         = id;
    command.line_addr  = mkc_line_addr_t'(line);
    tracker_state[key] = 2;
    tracker_line[key]  = line;
    tracker_write[key] = 1'b0;
    worst_status[key]  = FAB_OK;
    rows_left[key]     = 0;
    line_busy[line]    = 1'b1;
    commands.push_back(command);
  endfunction

  function automatic void clear_all();
    tracker_state.delete();
    tracker_line.delete();
    tracker_write.delete();
    expected_w.delete();
    worst_status.delete();
    line_busy.delete();
    commands.delete();
    row_writes.delete();
    row_data.delete();
    row_mask.delete();
    row_poison.delete();
    rows_left.delete();
    reads.delete();
    writes.delete();
    responses.delete();
    w_beats.delete();
    w_lasts.delete();
    expect_beat       = 1'b0;
    expect_read_done  = 1'b0;
    expect_write_done = 1'b0;
    expect_stray      = '{1'b0, 1'b0};
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DRIVE
  // The command and the row writes wait in their queues, the command held until taken.
  bit command_taken = 1'b0;
  bit row_taken = 1'b0;
  bit r_taken = 1'b0;
  bit b_taken = 1'b0;
  int r_index;
  int b_index;

  task automatic drive_idle();
    tk_mem_command_q   = '0;
    in_dt_write        = '0;
    in_dt_write_data   = '0;
    in_dt_write_mask   = '0;
    in_dt_write_poison = '0;
    mem_awready        = 1'b0;
    mem_wready         = 1'b0;
    mem_arready        = 1'b0;
    mem_rvalid         = 1'b0;
    mem_bvalid         = 1'b0;
    mem_rid            = '0;
    mem_rdata          = '0;
    mem_rresp          = '0;
    mem_rlast          = 1'b0;
    mem_ruser          = '0;
    mem_bid            = '0;
    mem_bresp          = '0;
  endtask

  task automatic drive_trackers();
    mkc_hn_tracker_t id;
    int              line;
    if (command_taken) void'(commands.pop_front());
    if (row_taken) begin
      void'(row_writes.pop_front());
      void'(row_data.pop_front());
      void'(row_mask.pop_front());
      void'(row_poison.pop_front());
    end
    command_taken = 1'b0;
    row_taken     = 1'b0;
    if (running && $urandom_range(99) < command_percent && pick_idle(id, line)) begin
      if ($urandom_range(1) == 0) start_write(id, line);
      else start_read(id, line);
    end
    in_dt_write = '0;
    if (row_writes.size() > 0) begin
      in_dt_write        = row_writes[0];
      in_dt_write_data   = row_data[0];
      in_dt_write_mask   = row_mask[0];
      in_dt_write_poison = row_poison[0];
    end
    // a write's command goes out once its rows are in
    tk_mem_command_q = '0;
    if (commands.size() > 0 && rows_left[key_of(commands[0].id)] == 0) begin
      tk_mem_command_q = commands[0];
    end
  endtask

  function automatic bit stray_id(output mkc_hn_tracker_t id);
    id.kind  = mkc_hn_kind_e'($urandom_range(3));
    id.index = mkc_hn_index_t'($urandom_range(127));
    if (tracker_state.exists(key_of(id)) && tracker_state[key_of(id)] == 2) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drive_slave();
    mkc_hn_tracker_t id;
    int              count;
    mem_arready = ($urandom_range(99) < ready_percent);
    mem_awready = ($urandom_range(99) < ready_percent);
    mem_wready  = ($urandom_range(99) < ready_percent);
    // R beat, held until taken
    if (r_taken || !mem_rvalid) begin
      mem_rvalid = 1'b0;
      r_index    = -1;
      count      = 0;
      foreach (reads[i]) begin
        if (reads[i].ready_cycle <= cycle && $urandom_range(count) == 0) r_index = i;
        if (reads[i].ready_cycle <= cycle) count++;
      end
      if ($urandom_range(99) < stray_percent && stray_id(id)) begin
        r_index    = -2;
        mem_rvalid = 1'b1;
        mem_rid    = MEM_ID_W'(id);
        mem_rlast  = 1'b1;
        mem_rresp  = 2'b00;
        mem_rdata  = random_data();
        mem_ruser  = '0;
      end else if (r_index >= 0 && $urandom_range(99) < response_percent) begin
        burst_t burst = reads[r_index];
        touch(burst.line, burst.beat);
        mem_rvalid = 1'b1;
        mem_rid    = MEM_ID_W'(burst.id);
        mem_rlast  = (burst.beat == ROWS - 1);
        mem_rresp  = random_response();
        mem_rdata  = memory_data[memory_key(burst.line, burst.beat)];
        mem_ruser  = memory_poison[memory_key(burst.line, burst.beat)] | random_poison();
      end
    end
    r_taken = 1'b0;
    // B, held until taken
    if (b_taken || !mem_bvalid) begin
      mem_bvalid = 1'b0;
      b_index    = -1;
      foreach (responses[i]) begin
        if (responses[i].ready_cycle <= cycle && (b_index < 0 || $urandom_range(1) == 0)) begin
          b_index = i;
        end
      end
      if ($urandom_range(99) < stray_percent && stray_id(id)) begin
        if (!(tracker_state.exists(key_of(id)) && tracker_state[key_of(id)] != 0)) begin
          b_index    = -2;
          mem_bvalid = 1'b1;
          mem_bid    = MEM_ID_W'(id);
          mem_bresp  = 2'b00;
        end
      end else if (b_index >= 0 && $urandom_range(99) < response_percent) begin
        mem_bvalid = 1'b1;
        mem_bid    = MEM_ID_W'(responses[b_index].id);
        mem_bresp  = random_response();
      end
    end
    b_taken = 1'b0;
  endtask

  function automatic bit reset_draw();
    return $urandom_range(reset_period) == 0;
  endfunction

  always @(negedge clk) begin
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
    end else if (running && reset_period > 0 && cycle > 50 && reset_draw()) begin
      reset_left = 2 + $urandom_range(4);
      rst_n      = 1'b0;
      resets_done++;
      clear_all();
    end
    if (!rst_n) begin
      drive_idle();
      command_taken = 1'b0;
      row_taken     = 1'b0;
      r_taken       = 1'b0;
      b_taken       = 1'b0;
    end else begin
      drive_trackers();
      drive_slave();
    end
  end

  // OBSERVE
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ready_check = 1'b0;
    end else begin
      check_outputs();
      observe_trackers();
      observe_slave();
    end
  end

  task automatic check_outputs();
    if (expect_beat != mem_all_r_q.valid) begin
      fail($sformatf("R beat to the buffer %0d, expected %0d", mem_all_r_q.valid, expect_beat));
    end else if (expect_beat) begin
      if (mem_all_r_q != beat_expected || mem_all_r_data_q !== beat_data ||
          mem_all_r_poison_q !== beat_poison) begin
        fail($sformatf("R beat %p, expected %p", mem_all_r_q, beat_expected));
      end
    end
    if (expect_read_done != mem_tk_read_done.valid) begin
      fail($sformatf("read done %0d, expected %0d", mem_tk_read_done.valid, expect_read_done));
    end else if (expect_read_done && (mem_tk_read_done.id != beat_expected.id ||
                                      mem_tk_read_done.status != read_done_status)) begin
      fail($sformatf("read done %p, expected status %0d", mem_tk_read_done, read_done_status));
    end
    if (expect_write_done != mem_tk_write_done.valid) begin
      fail($sformatf("write done %0d, expected %0d", mem_tk_write_done.valid, expect_write_done));
    end else if (expect_write_done && mem_tk_write_done != write_done_expected) begin
      fail($sformatf("write done %p, expected %p", mem_tk_write_done, write_done_expected));
    end
    for (int e = 0; e < 2; e++) begin
      if (expect_stray[e] != mem_rg_err[e].valid) begin
        fail($sformatf(
             "stray %s event %0d, expected %0d",
             e == 0 ? "R" : "B",
             mem_rg_err[e].valid,
             expect_stray[e]
             ));
      end else if (expect_stray[e] && (mem_rg_err[e].kind != ERR_PROTOCOL ||
                                       mem_rg_err[e].port != MEMORY_PORT)) begin
        fail($sformatf("stray record %p", mem_rg_err[e]));
      end
    end
    expect_beat       = 1'b0;
    expect_read_done  = 1'b0;
    expect_write_done = 1'b0;
    expect_stray      = '{1'b0, 1'b0};
    if (ready_check && (!mem_rready || !mem_bready)) fail("R or B not ready after reset");
    ready_check = 1'b1;
  endtask

  task automatic observe_trackers();
    if (tk_mem_command_q.valid && mem_tk_ready) command_taken = 1'b1;
    if (in_dt_write.valid && dt_in_write_ready) begin
      row_taken = 1'b1;
      rows_left[key_of(in_dt_write.id)]--;
      if (rows_left[key_of(in_dt_write.id)] == 0) tracker_state[key_of(in_dt_write.id)] = 2;
    end
  endtask

  task automatic observe_slave();
    mkc_hn_tracker_t id;
    int              key;
    int              line;
    wbeat_t          beat;
    // AR
    if (mem_arvalid && mem_arready) begin
      burst_t burst;
      id = mkc_hn_tracker_t'(mem_arid);
      key = key_of(id);
      if (!tracker_state.exists(key) || tracker_state[key] != 2 || tracker_write[key]) begin
        fail($sformatf("AR for tracker %0h with no read command", mem_arid));
      end else if (mem_araddr != MEM_ADDR_W'(tracker_line[key]) << 6 ||
                   mem_arlen != MEM_LEN_W'(ROWS - 1) || mem_arburst != 2'b01 ||
                   mem_arsize != 3'($clog2(
              DATA_WIDTH / 8
          ))) begin
        fail($sformatf(
             "AR address %0h length %0d size %0d burst %0d for tracker %0h",
             mem_araddr,
             mem_arlen,
             mem_arsize,
             mem_arburst,
             mem_arid
             ));
      end
      burst.id          = id;
      burst.line        = tracker_line[key];
      burst.beat        = 0;
      burst.beats_left  = ROWS;
      burst.ready_cycle = cycle + 2 + $urandom_range(20);
      reads.push_back(burst);
    end
    // R
    if (mem_rvalid && mem_rready) begin
      r_taken = 1'b1;
      id      = mkc_hn_tracker_t'(mem_rid);
      if (r_index == -2) begin
        expect_stray[0] = 1'b1;
        strays++;
      end else begin
        key = key_of(id);
        expect_beat          = 1'b1;
        beat_expected        = '0;
        beat_expected.valid  = 1'b1;
        beat_expected.id     = id;
        beat_expected.beat   = 1'(reads[r_index].beat);
        beat_expected.last   = mem_rlast;
        beat_expected.status = status_of(mem_rresp);
        beat_data            = mem_rdata;
        beat_poison          = mem_ruser;
        worst_status[key]    = worse(worst_status[key], status_of(mem_rresp));
        reads[r_index].beat++;
        if (mem_rlast) begin
          expect_read_done = 1'b1;
          read_done_status = worst_status[key];
          line_busy.delete(reads[r_index].line);
          tracker_state[key] = 0;
          reads.delete(r_index);
          reads_done++;
        end
      end
    end
    // AW
    if (mem_awvalid && mem_awready) begin
      burst_t burst;
      id = mkc_hn_tracker_t'(mem_awid);
      key = key_of(id);
      if (!tracker_state.exists(key) || tracker_state[key] != 2 || !tracker_write[key]) begin
        fail($sformatf("AW for tracker %0h with no write command", mem_awid));
      end else if (mem_awaddr != MEM_ADDR_W'(tracker_line[key]) << 6 ||
                   mem_awlen != MEM_LEN_W'(ROWS - 1) || mem_awburst != 2'b01 ||
                   mem_awsize != 3'($clog2(
              DATA_WIDTH / 8
          ))) begin
        fail($sformatf("AW address %0h length %0d for tracker %0h", mem_awaddr, mem_awlen, mem_awid
             ));
      end
      burst.id         = id;
      burst.line       = tracker_line[key];
      burst.beat       = 0;
      burst.beats_left = ROWS;
      writes.push_back(burst);
    end
    // W, in AW order, possibly ahead of its AW handshake
    if (mem_wvalid && mem_wready) begin
      wbeat_t taken;
      taken.data   = mem_wdata;
      taken.strobe = mem_wstrb;
      taken.user   = mem_wuser;
      w_beats.push_back(taken);
      w_lasts.push_back(mem_wlast);
      if (w_beats.size() > writes.size() * ROWS + ROWS) fail("W beats ahead of every AW");
    end
    while (writes.size() > 0 && w_beats.size() > 0) begin
      wbeat_t seen = w_beats.pop_front();
      bit     last = w_lasts.pop_front();
      key  = key_of(writes[0].id);
      line = writes[0].line;
      beat = expected_w[key][writes[0].beat];
      if (seen.strobe !== beat.strobe || seen.user !== beat.user ||
          last != (writes[0].beat == ROWS - 1)) begin
        fail($sformatf(
             "W beat %0d of tracker %0h: strobe %h user %b last %0d, expected %h %b",
             writes[0].beat,
             writes[0].id,
             seen.strobe,
             seen.user,
             last,
             beat.strobe,
             beat.user
             ));
      end
      for (int i = 0; i < STRB_W; i++) begin
        if (beat.strobe[i] && seen.data[i*8+:8] !== beat.data[i*8+:8]) begin
          fail($sformatf(
               "W beat %0d of tracker %0h byte %0d is %02h, expected %02h",
               writes[0].beat,
               writes[0].id,
               i,
               seen.data[i*8+:8],
               beat.data[i*8+:8]
               ));
          break;
        end
      end
      touch(line, writes[0].beat);
      for (int i = 0; i < STRB_W; i++) begin
        if (seen.strobe[i])
          memory_data[memory_key(line, writes[0].beat)][i*8+:8] = seen.data[i*8+:8];
      end
      for (int k = 0; k < POISON_W; k++) begin
        if (|seen.strobe[k*8+:8]) memory_poison[memory_key(line, writes[0].beat)][k] = seen.user[k];
      end
      writes[0].beat++;
      if (writes[0].beat == ROWS) begin
        burst_t burst = writes.pop_front();
        burst.ready_cycle = cycle + 1 + $urandom_range(20);
        responses.push_back(burst);
      end
    end
    // B
    if (mem_bvalid && mem_bready) begin
      b_taken = 1'b1;
      if (b_index == -2) begin
        expect_stray[1] = 1'b1;
        strays++;
      end else begin
        burst_t burst = responses[b_index];
        key = key_of(burst.id);
        expect_write_done          = 1'b1;
        write_done_expected        = '0;
        write_done_expected.valid  = 1'b1;
        write_done_expected.id     = burst.id;
        write_done_expected.status = status_of(mem_bresp);
        line_busy.delete(burst.line);
        tracker_state[key] = 0;
        responses.delete(b_index);
        writes_done++;
      end
    end
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("response=%d", response_percent));
    void'($value$plusargs("error=%d", error_percent));
    void'($value$plusargs("stray=%d", stray_percent));
    void'($value$plusargs("reset=%d", reset_period));
    void'($value$plusargs("command=%d", command_percent));
    clear_all();
    // A falling edge at the start, so the asynchronous reset takes hold before the first clock.
    rst_n = 1'b1;
    drive_idle();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle >= cycles);
    running = 1'b0;
    strays_asked  = stray_percent;
    stray_percent = 0;
    repeat (400) @(posedge clk);
    foreach (tracker_state[key]) begin
      if (tracker_state[key] != 0) fail($sformatf("tracker %0h never finished", key));
    end
    if (reads_done < cycles / 100 || writes_done < cycles / 100) begin
      fail($sformatf("only %0d reads and %0d writes finished", reads_done, writes_done));
    end
    if (strays_asked > 0 && strays == 0) fail("no stray response was sent");
    $display("RESULT reads=%0d writes=%0d strays=%0d resets=%0d", reads_done, writes_done, strays,
             resets_done);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", failures);
    $finish;
  end

endmodule
