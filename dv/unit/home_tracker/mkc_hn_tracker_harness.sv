// Tracker unit harness: behavioural neighbours of mkc_hn_tracker and the flows checked against them.
module mkc_hn_tracker_harness
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 256,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 8,
  parameter int unsigned IO_WRITE_TRACKERS = 8,
  parameter int unsigned EVICT_TRACKERS    = 2
) (
  output logic        finished,
  output int unsigned failures
);

  localparam int unsigned NUM_TRACKERS      = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int unsigned POISON_W          = DATA_WIDTH / 64;
  localparam int unsigned BEATS             = (DATA_WIDTH == 256) ? 2 : 1;
  localparam int unsigned WRITE_BASE        = HOME_TRACKERS;
  localparam int unsigned EVICT_BASE        = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned FLOW_LIMIT        = 3000;  // cycles a flow may take, timeouts included
  localparam int unsigned END_SLACK         = 16;    // cycles from a flow's last event to its free

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycle = 0;
  int unsigned seed;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  mkc_hn_alloc_t           pl_tk_alloc;
  mkc_hn_load_t            pl_tk_load;
  mkc_hn_sf_write_t        tk_pl_sf_write_q;
  logic                    pl_tk_sf_write_ready_q;
  logic [NUM_TRACKERS-1:0] tk_all_free;
  mkc_line_addr_t          pl_all_line_q [NUM_TRACKERS];
  mkc_hn_ack_t             in_tk_ack;
  logic                    in_tk_link_abort;
  logic                    in_all_link_down;
  logic                    tk_in_link_clean;
  logic [NUM_TRACKERS-1:0] tk_in_answered_q;
  logic [NUM_TRACKERS-1:0] tk_in_data_expected_q;
  logic [NUM_TRACKERS-1:0] tk_in_ack_expected_q;
  mkc_hn_snoop_done_t      sn_tk_done;
  mkc_hn_presence_t        sn_tk_pending_q [NUM_TRACKERS];
  mkc_hn_dbuf_written_t    dt_all_written;
  mkc_hn_mem_command_t     tk_mem_command_q;
  logic                    mem_tk_ready;
  mkc_hn_mem_done_t        mem_tk_read_done;
  mkc_hn_mem_done_t        mem_tk_write_done;
  mkc_hn_mem_beat_t        mem_all_r_q;
  logic [POISON_W-1:0]     mem_all_r_poison_q;
  mkc_hn_tx_want_t         tk_all_want_q [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] eg_tk_grant_sent;
  logic [NUM_TRACKERS-1:0] eg_tk_completion_sent;
  logic [NUM_TRACKERS-1:0] eg_tk_data_sent;
  logic [TIMEOUT_W-1:0]    rg_tk_snoop_timeout;
  logic [TIMEOUT_W-1:0]    rg_tk_mem_timeout;
  logic [TIMEOUT_W-1:0]    rg_tk_req_timeout;
  mkc_hn_err_event_t       tk_rg_err [TK_ERR_PORTS];

  mkc_hn_tracker #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pl_tk_alloc            (pl_tk_alloc),
    .pl_tk_load             (pl_tk_load),
    .tk_pl_sf_write_q       (tk_pl_sf_write_q),
    .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
    .tk_all_free            (tk_all_free),
    .pl_all_line_q          (pl_all_line_q),
    .in_tk_ack              (in_tk_ack),
    .in_tk_link_abort       (in_tk_link_abort),
    .in_all_link_down       (in_all_link_down),
    .tk_in_link_clean       (tk_in_link_clean),
    .tk_in_answered_q       (tk_in_answered_q),
    .tk_in_data_expected_q  (tk_in_data_expected_q),
    .tk_in_ack_expected_q   (tk_in_ack_expected_q),
    .sn_tk_done             (sn_tk_done),
    .sn_tk_pending_q        (sn_tk_pending_q),
    .dt_all_written         (dt_all_written),
    .tk_mem_command_q       (tk_mem_command_q),
    .mem_tk_ready           (mem_tk_ready),
    .mem_tk_read_done       (mem_tk_read_done),
    .mem_tk_write_done      (mem_tk_write_done),
    .mem_all_r_q            (mem_all_r_q),
    .mem_all_r_poison_q     (mem_all_r_poison_q),
    .tk_all_want_q          (tk_all_want_q),
    .eg_tk_grant_sent       (eg_tk_grant_sent),
    .eg_tk_completion_sent  (eg_tk_completion_sent),
    .eg_tk_data_sent        (eg_tk_data_sent),
    .rg_tk_snoop_timeout    (rg_tk_snoop_timeout),
    .rg_tk_mem_timeout      (rg_tk_mem_timeout),
    .rg_tk_req_timeout      (rg_tk_req_timeout),
    .tk_rg_err              (tk_rg_err)
  );

  // TRACKER NUMBERING
  function automatic mkc_hn_tracker_t tracker_id(int unsigned t);
    mkc_hn_tracker_t id;
    if (t < WRITE_BASE) begin
      id = '{kind: HN_KIND_HOME, index: mkc_hn_index_t'(t)};
    end else if (t < EVICT_BASE) begin
      id = '{kind: HN_KIND_IO_WRITE, index: mkc_hn_index_t'(t - WRITE_BASE)};
    end else begin
      id = '{kind: HN_KIND_EVICT, index: mkc_hn_index_t'(t - EVICT_BASE)};
    end
    return id;
  endfunction

  function automatic int unsigned tracker_of(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index);
      HN_KIND_IO_WRITE: return WRITE_BASE + int'(id.index);
      default:          return EVICT_BASE + int'(id.index);
    endcase
  endfunction

  // Agent numbers past the configuration's CPU ports fold back onto them.
  function automatic mkc_hn_presence_t agent(int unsigned p);
    return mkc_hn_presence_t'(1) << (p % NUM_CPU_PORTS);
  endfunction

  localparam bit SOLO = (NUM_CPU_PORTS == 1);  // no agent besides the requester
  localparam mkc_hn_presence_t AGENTS = mkc_hn_presence_t'((1 << NUM_CPU_PORTS) - 1);

  // PLANS
  // How the neighbours answer each tracker's transaction.
  mkc_hn_op_e          plan_op [NUM_TRACKERS];
  mkc_hn_port_t        plan_port [NUM_TRACKERS];
  mkc_tag_t            plan_tag [NUM_TRACKERS];
  bit                  plan_snoop_reply [NUM_TRACKERS];
  int unsigned         plan_snoop_delay [NUM_TRACKERS];
  bit                  plan_snoop_dirty [NUM_TRACKERS];
  mkc_hn_presence_t    plan_snoop_kept [NUM_TRACKERS];
  bit                  plan_mem_reply [NUM_TRACKERS];
  int unsigned         plan_mem_latency [NUM_TRACKERS];
  mkc_fab_status_e     plan_read_status [NUM_TRACKERS][2];
  logic [POISON_W-1:0] plan_read_poison [NUM_TRACKERS][2];
  mkc_fab_status_e     plan_write_status [NUM_TRACKERS];
  bit                  plan_send_data [NUM_TRACKERS];
  bit                  plan_ack [NUM_TRACKERS];
  bit                  plan_commit [NUM_TRACKERS];

  // RECORDS
  string               memory_log [NUM_TRACKERS][$];
  string               update_log [NUM_TRACKERS][$];
  string               message_log [NUM_TRACKERS][$];
  string               error_log [NUM_TRACKERS][$];
  int unsigned         flit_count [NUM_TRACKERS][2];
  mkc_fab_status_e     flit_status [NUM_TRACKERS][2];
  mkc_chi_state_e      flit_state [NUM_TRACKERS][2];
  bit                  freed [NUM_TRACKERS];
  int unsigned         time_load [NUM_TRACKERS];
  int unsigned         time_free [NUM_TRACKERS];
  int unsigned         time_ack [NUM_TRACKERS];
  int unsigned         time_answer [NUM_TRACKERS];
  int unsigned         time_snoop_done [NUM_TRACKERS];
  int unsigned         time_read [NUM_TRACKERS];
  int unsigned         time_write_done [NUM_TRACKERS];
  int unsigned         time_read_done [NUM_TRACKERS];
  int unsigned         time_update [NUM_TRACKERS];
  int unsigned         time_error [NUM_TRACKERS];
  bit                  held_read [NUM_TRACKERS];
  bit                  held_write [NUM_TRACKERS];
  mkc_line_addr_t      line_q [NUM_TRACKERS];
  mkc_hn_presence_t    pending_q [NUM_TRACKERS];

  assign pl_all_line_q   = line_q;
  assign sn_tk_pending_q = pending_q;

  int unsigned         flows_done = 0;

  function automatic void fail(string message);
    $display("ERROR [%0d bits, cycle %0d] %s", DATA_WIDTH, cycle, message);
    failures++;
  endfunction

  function automatic void clear_records(int unsigned t);
    memory_log[t].delete();
    update_log[t].delete();
    message_log[t].delete();
    error_log[t].delete();
    for (int unsigned b = 0; b < 2; b++) begin
      flit_count[t][b] = 0;
    end
    freed[t]           = 1'b0;
    time_load[t]       = 0;
    time_free[t]       = 0;
    time_ack[t]        = 0;
    time_answer[t]     = 0;
    time_snoop_done[t] = 0;
    time_read[t]       = 0;
    time_write_done[t] = 0;
    time_read_done[t]  = 0;
    time_update[t]     = 0;
    time_error[t]      = 0;
    held_read[t]       = 1'b0;
    held_write[t]      = 1'b0;
  endfunction

  function automatic void default_plan(int unsigned t);
    plan_snoop_reply[t]  = 1'b1;
    plan_snoop_delay[t]  = 8 + $urandom_range(20);
    plan_snoop_dirty[t]  = 1'b0;
    plan_snoop_kept[t]   = '0;
    plan_mem_reply[t]    = 1'b1;
    plan_mem_latency[t]  = 6 + $urandom_range(20);
    plan_write_status[t] = FAB_OK;
    plan_send_data[t]    = 1'b1;
    plan_ack[t]          = 1'b1;
    plan_commit[t]       = 1'b1;
    for (int unsigned b = 0; b < 2; b++) begin
      plan_read_status[t][b] = FAB_OK;
      plan_read_poison[t][b] = '0;
    end
  endfunction

  // EXPECTED TEXT
  function automatic string read_of(mkc_line_addr_t line);
    return $sformatf("read %h", line);
  endfunction

  function automatic string write_of(mkc_line_addr_t line, bit old_line, bit merge, bit partial);
    return $sformatf("write %h %s merge %0d partial %0d", line, old_line ? "old" : "own", merge,
                     partial);
  endfunction

  function automatic string update_of(mkc_line_addr_t line, mkc_hn_way_t way,
                                      mkc_hn_presence_t presence, bit unique_bit);
    return $sformatf("update %h way %0d valid %0d unique %0d presence %b", line, way,
                     presence != '0, unique_bit, presence);
  endfunction

  function automatic string grant_of(mkc_hn_port_t port, mkc_tag_t tag);
    return $sformatf("grant port %0d tag %h", port, tag);
  endfunction

  function automatic string completion_of(mkc_fab_status_e status);
    return $sformatf("completion %s", status.name());
  endfunction

  function automatic string error_of(mkc_hn_err_type_e kind, mkc_hn_port_t port, bit tag_valid,
                                     mkc_tag_t tag, bit answered, mkc_hn_presence_t agents);
    return $sformatf("%s port %0d tag %s answered %0d agents %b", kind.name(), port,
                     tag_valid ? $sformatf("%h", tag) : "none", answered, agents);
  endfunction

  // PIPELINE MODEL
  typedef struct {
    int unsigned  tracker;
    mkc_hn_op_e   op;
    mkc_hn_port_t port;
    mkc_tag_t     tag;
    bit           waiting;
  } alloc_item_t;

  typedef struct {
    int unsigned      tracker;
    bit               hit;
    mkc_hn_way_t      way;
    mkc_hn_presence_t presence;
    bit               exclusive;
    mkc_hn_presence_t targets;       // snoops the pipeline sends with the load
    bit               victim;
    int unsigned      evict;
    mkc_line_addr_t   victim_line;
    mkc_hn_presence_t victim_presence;
    bit               victim_exclusive;
  } load_item_t;

  alloc_item_t alloc_queue[$];
  load_item_t  load_queue[$];
  int unsigned allocs_issued [NUM_TRACKERS];
  int unsigned loads_issued [NUM_TRACKERS];
  int unsigned update_ready_percent = 70;

  // SNOOP UNIT MODEL
  typedef struct {
    int unsigned      tracker;
    int unsigned      due;
    bit               dirty;
    mkc_hn_presence_t kept;
  } done_item_t;

  done_item_t done_queue[$];

  function automatic void start_snoops(int unsigned t, mkc_hn_presence_t targets);
    if (targets == '0) begin
      return;
    end
    pending_q[t] = targets;
    if (plan_snoop_reply[t]) begin
      done_queue.push_back('{tracker: t, due: cycle + plan_snoop_delay[t], dirty: plan_snoop_dirty[t],
                             kept: plan_snoop_kept[t]});
    end
  endfunction

  always @(posedge clk) begin
    pl_tk_alloc <= '0;
    pl_tk_load  <= '0;
    if (alloc_queue.size() != 0) begin
      alloc_item_t item;
      item = alloc_queue.pop_front();
      pl_tk_alloc <= '{valid: 1'b1, id: tracker_id(item.tracker), op: item.op, port: item.port,
                       tag: item.tag, waiting: item.waiting};
      allocs_issued[item.tracker]++;
    end
    if (load_queue.size() != 0) begin
      load_item_t item;
      item = load_queue.pop_front();
      pl_tk_load <= '{
          valid: 1'b1,
          id: tracker_id(item.tracker),
          hit: item.hit,
          way: item.way,
          entry: '{valid: item.hit, exclusive: item.exclusive, presence: item.presence, tag: '0},
          victim: item.victim,
          evict_index: mkc_hn_index_t'(item.evict),
          victim_entry: '{valid: item.victim, exclusive: item.victim_exclusive,
                          presence: item.victim_presence, tag: '0}
      };
      time_load[item.tracker] = cycle + 1;
      start_snoops(item.tracker, item.targets);
      if (item.victim) begin
        line_q[EVICT_BASE+item.evict] = item.victim_line;
        time_load[EVICT_BASE+item.evict] = cycle + 1;
        start_snoops(EVICT_BASE + item.evict, item.victim_presence);
      end
      loads_issued[item.tracker]++;
    end
    pl_tk_sf_write_ready_q <= ($urandom_range(99) < update_ready_percent);
    if (rst_n && tk_pl_sf_write_q.valid && pl_tk_sf_write_ready_q) begin
      int unsigned t;
      t = tracker_of(tk_pl_sf_write_q.id);
      if (tk_pl_sf_write_q.line_addr != line_q[t]) begin
        fail($sformatf("update of tracker %0d names line %h, not %h", t,
                       tk_pl_sf_write_q.line_addr, line_q[t]));
      end
      update_log[t].push_back(update_of(tk_pl_sf_write_q.line_addr, tk_pl_sf_write_q.way,
                                        tk_pl_sf_write_q.presence, tk_pl_sf_write_q.exclusive));
      if (tk_pl_sf_write_q.entry_valid != (tk_pl_sf_write_q.presence != '0)) begin
        fail($sformatf("update of tracker %0d with valid %0d and presence %b", t,
                       tk_pl_sf_write_q.entry_valid, tk_pl_sf_write_q.presence));
      end
      time_update[t] = cycle;
    end
  end

  always @(posedge clk) begin
    sn_tk_done <= '0;
    for (int unsigned k = 0; k < done_queue.size(); k++) begin
      if (done_queue[k].due <= cycle) begin
        done_item_t item;
        item = done_queue[k];
        done_queue.delete(k);
        sn_tk_done <= '{valid: 1'b1, id: tracker_id(item.tracker), dirty: item.dirty,
                        kept: item.kept};
        pending_q[item.tracker]       = '0;
        time_snoop_done[item.tracker] = cycle + 1;
        break;
      end
    end
  end

  // MEMORY MODEL
  typedef struct {
    int unsigned         tracker;
    int unsigned         due;
    bit                  beat;
    bit                  last;
    mkc_fab_status_e     status;
    mkc_fab_status_e     worst;
    logic [POISON_W-1:0] poison;
  } beat_item_t;

  typedef struct {
    int unsigned     tracker;
    int unsigned     due;
    mkc_fab_status_e status;
  } b_item_t;

  beat_item_t  beat_queue[$];
  b_item_t     b_queue[$];
  int unsigned memory_ready_percent = 80;

  function automatic void schedule_read(int unsigned t, int unsigned due);
    mkc_fab_status_e worst;
    worst = FAB_OK;
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (plan_read_status[t][b] > worst) begin
        worst = plan_read_status[t][b];
      end
    end
    for (int unsigned b = 0; b < BEATS; b++) begin
      beat_queue.push_back('{tracker: t, due: due + b, beat: b[0], last: (b == BEATS - 1),
                             status: plan_read_status[t][b], worst: worst,
                             poison: plan_read_poison[t][b]});
    end
  endfunction

  always @(posedge clk) begin
    mem_tk_ready <= ($urandom_range(99) < memory_ready_percent);
    if (rst_n && tk_mem_command_q.valid && mem_tk_ready) begin
      int unsigned t;
      t = tracker_of(tk_mem_command_q.id);
      if (tk_mem_command_q.line_addr != line_q[t]) begin
        fail($sformatf("burst of tracker %0d names line %h, not %h", t, tk_mem_command_q.line_addr,
                       line_q[t]));
      end
      if (tk_mem_command_q.write) begin
        memory_log[t].push_back(write_of(tk_mem_command_q.line_addr,
                                         tk_mem_command_q.line == DBUF_OLD,
                                         tk_mem_command_q.merge, tk_mem_command_q.partial));
        if (plan_mem_reply[t]) begin
          b_queue.push_back('{tracker: t, due: cycle + plan_mem_latency[t],
                              status: plan_write_status[t]});
        end else begin
          held_write[t] = 1'b1;
        end
      end else begin
        memory_log[t].push_back(read_of(tk_mem_command_q.line_addr));
        time_read[t] = cycle;
        if (plan_mem_reply[t]) begin
          schedule_read(t, cycle + plan_mem_latency[t]);
        end else begin
          held_read[t] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    mem_all_r_q        <= '0;
    mem_all_r_poison_q <= '0;
    mem_tk_read_done   <= '0;
    for (int unsigned k = 0; k < beat_queue.size(); k++) begin
      if (beat_queue[k].due <= cycle) begin
        beat_item_t item;
        item = beat_queue[k];
        beat_queue.delete(k);
        mem_all_r_q <= '{valid: 1'b1, id: tracker_id(item.tracker), beat: item.beat,
                         last: item.last, status: item.status};
        mem_all_r_poison_q <= item.poison;
        if (item.last) begin
          mem_tk_read_done <= '{valid: 1'b1, id: tracker_id(item.tracker), status: item.worst};
          time_read_done[item.tracker] = cycle + 1;
        end
        break;
      end
    end
  end

  always @(posedge clk) begin
    mem_tk_write_done <= '0;
    for (int unsigned k = 0; k < b_queue.size(); k++) begin
      if (b_queue[k].due <= cycle) begin
        b_item_t item;
        item = b_queue[k];
        b_queue.delete(k);
        mem_tk_write_done <= '{valid: 1'b1, id: tracker_id(item.tracker), status: item.status};
        time_write_done[item.tracker] = cycle + 1;
        break;
      end
    end
  end

  // EGRESS MODEL
  // Sent pulses come in the pick cycle from the want records, as the egress gives them. A
  // bypass takes the R beat in the cycle it is written.
  logic [NUM_TRACKERS-1:0] accept_q;
  logic                    bypass_accept_q;
  logic [NUM_TRACKERS-1:0] bypass_now;
  int unsigned             accept_percent = 60;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      bypass_now[i]            = mem_all_r_q.valid && tracker_of(mem_all_r_q.id) == i &&
                                 tk_all_want_q[i].data_bypass && !tk_all_want_q[i].data &&
                                 bypass_accept_q;
      eg_tk_grant_sent[i]      = tk_all_want_q[i].grant & accept_q[i];
      eg_tk_completion_sent[i] = tk_all_want_q[i].completion & accept_q[i];
      eg_tk_data_sent[i]       = (tk_all_want_q[i].data & accept_q[i]) | bypass_now[i];
    end
  end

  // REQUESTER MODELS
  typedef struct {
    int unsigned         tracker;
    int unsigned         due;
    mkc_hn_data_source_e source;
    bit                  last;
  } written_item_t;

  typedef struct {
    int unsigned tracker;
    int unsigned due;
    bit          commit;
  } ack_item_t;

  written_item_t written_queue[$];
  ack_item_t     ack_queue[$];

  function automatic bit acknowledged(mkc_hn_op_e op);
    return op inside {HN_OP_READ_SHARED, HN_OP_READ_UNIQUE, HN_OP_CLEAN_UNIQUE};
  endfunction

  function automatic void send_data(int unsigned t, int unsigned due);
    for (int unsigned b = 0; b < BEATS; b++) begin
      written_queue.push_back('{tracker: t, due: due + b,
                                source: (t >= WRITE_BASE) ? DATA_SRC_IO_WRITE : DATA_SRC_WRITE_BACK,
                                last: (b == BEATS - 1)});
    end
  endfunction

  always @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      accept_q[i] <= ($urandom_range(99) < accept_percent);
    end
    bypass_accept_q <= ($urandom_range(99) < accept_percent);

    for (int unsigned i = 0; rst_n && i < NUM_TRACKERS; i++) begin
      if ((eg_tk_grant_sent[i] || eg_tk_completion_sent[i] || eg_tk_data_sent[i]) &&
          (tk_all_want_q[i].port != plan_port[i] || tk_all_want_q[i].tag != plan_tag[i])) begin
        fail($sformatf("tracker %0d sent to port %0d tag %h, not port %0d tag %h", i,
                       tk_all_want_q[i].port, tk_all_want_q[i].tag, plan_port[i], plan_tag[i]));
      end
      if (eg_tk_grant_sent[i]) begin
        message_log[i].push_back(grant_of(tk_all_want_q[i].port, tk_all_want_q[i].tag));
        if (plan_send_data[i]) begin
          send_data(i, cycle + 4);
        end
      end
      if (eg_tk_completion_sent[i]) begin
        message_log[i].push_back(completion_of(tk_all_want_q[i].completion_status));
        time_answer[i] = cycle;
        if (plan_ack[i] && (acknowledged(plan_op[i]) || i >= WRITE_BASE)) begin
          ack_queue.push_back('{tracker: i, due: cycle + 4, commit: plan_commit[i]});
        end
      end
      if (eg_tk_data_sent[i]) begin
        int unsigned     beat;
        mkc_fab_status_e status;
        bit              all_in;
        beat   = bypass_now[i] ? int'(mem_all_r_q.beat) : int'(tk_all_want_q[i].data_beat);
        status = bypass_now[i] ? mem_all_r_q.status : tk_all_want_q[i].data_status;
        flit_count[i][beat]++;
        flit_status[i][beat] = status;
        flit_state[i][beat]  = (status == FAB_NONDATA_ERR) ? CHI_STATE_S :
                               tk_all_want_q[i].data_state;
        all_in = 1'b1;
        for (int unsigned b = 0; b < BEATS; b++) begin
          all_in &= (flit_count[i][b] != 0);
        end
        if (all_in) begin
          time_answer[i] = cycle;
          if (plan_ack[i] && acknowledged(plan_op[i])) begin
            ack_queue.push_back('{tracker: i, due: cycle + 4, commit: 1'b1});
          end
        end
      end
      if (tk_all_free[i]) begin
        freed[i]     = 1'b1;
        time_free[i] = cycle;
      end
    end

    for (int unsigned e = 0; rst_n && e < TK_ERR_PORTS; e++) begin
      if (tk_rg_err[e].valid) begin
        int unsigned t;
        t = tracker_of(tk_rg_err[e].id);
        error_log[t].push_back(error_of(tk_rg_err[e].kind, tk_rg_err[e].port,
                                        tk_rg_err[e].tag_valid, tk_rg_err[e].tag,
                                        tk_rg_err[e].answered, tk_rg_err[e].agents));
        time_error[t] = cycle;
      end
    end
  end

  always @(posedge clk) begin
    dt_all_written <= '0;
    for (int unsigned k = 0; k < written_queue.size(); k++) begin
      if (written_queue[k].due <= cycle) begin
        written_item_t item;
        item = written_queue[k];
        written_queue.delete(k);
        dt_all_written <= '{valid: 1'b1, id: tracker_id(item.tracker), line: DBUF_OWN,
                            last: item.last, source: item.source, poison: 1'b0};
        break;
      end
    end
  end

  always @(posedge clk) begin
    in_tk_ack <= '0;
    for (int unsigned k = 0; k < ack_queue.size(); k++) begin
      if (ack_queue[k].due <= cycle) begin
        ack_item_t item;
        item = ack_queue[k];
        ack_queue.delete(k);
        in_tk_ack <= '{valid: 1'b1, id: tracker_id(item.tracker), commit: item.commit};
        time_ack[item.tracker] = cycle + 1;
        break;
      end
    end
  end

  typedef string text_t[$];

  typedef enum int {
    LINK_WAITING,          // write waiting in its line's chain
    LINK_SNOOPING_DIRTY,   // write holding the line, owner's dirty data still to come
    LINK_SNOOPING_CLEAN,   // write holding the line, clean responses still to come
    LINK_SNOOPED_NO_DATA,  // every snoop answered with dirty data, write data still missing
    LINK_COMPLETED_DIRTY,  // every snoop answered, completion sent, no acknowledge
    LINK_COMPLETED_CLEAN,  // no snoop, completion sent, no acknowledge
    LINK_ACKNOWLEDGED,     // commit received, memory write under way
    LINK_ABORTED_DIRTY     // abort received, old line being written back
  } link_phase_e;

  // FLOW RUNNER
  // Steps, checks and flows live in a class, so that a call from a fork branch is not
  // inlined into it.
  class flow_runner;

    // FLOW STEPS
    int unsigned line_count = 0;

    function automatic mkc_line_addr_t fresh_line();
      line_count++;
      return {mkc_line_addr_t'($urandom) << 12} | mkc_line_addr_t'(line_count);
    endfunction

    task automatic request(int unsigned t, mkc_hn_op_e op, mkc_hn_port_t port, mkc_tag_t tag,
                           mkc_line_addr_t line, bit waiting);
      int unsigned count;
      clear_records(t);
      plan_op[t]   = op;
      plan_port[t] = port;
      plan_tag[t]  = tag;
      line_q[t]    = line;
      count        = allocs_issued[t];
      alloc_queue.push_back('{tracker: t, op: op, port: port, tag: tag, waiting: waiting});
      while (allocs_issued[t] == count) begin
        @(posedge clk);
      end
      @(posedge clk);
    endtask

    task automatic lookup(int unsigned t, bit hit, mkc_hn_way_t way, mkc_hn_presence_t presence,
                          bit exclusive, mkc_hn_presence_t targets);
      int unsigned count;
      count = loads_issued[t];
      load_queue.push_back('{tracker: t, hit: hit, way: way, presence: presence, exclusive: exclusive,
                             targets: targets, victim: 1'b0, evict: 0, victim_line: '0,
                             victim_presence: '0, victim_exclusive: 1'b0});
      while (loads_issued[t] == count) begin
        @(posedge clk);
      end
    endtask

    task automatic lookup_victim(int unsigned t, mkc_hn_way_t way, int unsigned evict,
                                 mkc_line_addr_t victim_line, mkc_hn_presence_t victim_presence,
                                 bit victim_exclusive);
      int unsigned count;
      count = loads_issued[t];
      clear_records(EVICT_BASE + evict);
      load_queue.push_back('{tracker: t, hit: 1'b0, way: way, presence: '0, exclusive: 1'b0,
                             targets: '0, victim: 1'b1, evict: evict, victim_line: victim_line,
                             victim_presence: victim_presence, victim_exclusive: victim_exclusive});
      while (loads_issued[t] == count) begin
        @(posedge clk);
      end
    endtask

    task automatic wait_free(int unsigned t);
      int unsigned start;
      start = cycle;
      while (!freed[t] && cycle - start < FLOW_LIMIT) begin
        @(posedge clk);
      end
      if (!freed[t]) begin
        fail($sformatf("tracker %0d (%s) never freed", t, plan_op[t].name()));
      end
      @(posedge clk);
    endtask

    task automatic wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    function automatic void release_snoop(int unsigned t, bit dirty);
      done_queue.push_back('{tracker: t, due: cycle, dirty: dirty, kept: '0});
    endfunction

    function automatic void release_memory(int unsigned t);
      if (held_read[t]) begin
        held_read[t] = 1'b0;
        schedule_read(t, cycle);
      end
      if (held_write[t]) begin
        held_write[t] = 1'b0;
        b_queue.push_back('{tracker: t, due: cycle, status: plan_write_status[t]});
      end
    endfunction

    // CHECKS
    function automatic text_t texts(string first = "", string second = "", string third = "");
      text_t list;
      if (first != "") list.push_back(first);
      if (second != "") list.push_back(second);
      if (third != "") list.push_back(third);
      return list;
    endfunction

    function automatic void check_list(string what, int unsigned t, text_t actual, text_t expected);
      bit same;
      same = (actual.size() == expected.size());
      for (int unsigned k = 0; same && k < actual.size(); k++) begin
        same = (actual[k] == expected[k]);
      end
      if (!same) begin
        fail($sformatf("tracker %0d (%s) %s:", t, plan_op[t].name(), what));
        foreach (expected[k]) $display("    expected %s", expected[k]);
        foreach (actual[k]) $display("    actual   %s", actual[k]);
      end
    endfunction

    // Every row once, with its status and, for a caching agent, the granted state.
    function automatic void check_flits(int unsigned t, mkc_fab_status_e status[2],
                                        mkc_chi_state_e state[2], bit with_state);
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (flit_count[t][b] != 1) begin
          fail($sformatf("tracker %0d (%s) sent beat %0d %0d times", t, plan_op[t].name(), b,
                         flit_count[t][b]));
        end else if (flit_status[t][b] != status[b] ||
                     (with_state && flit_state[t][b] != state[b])) begin
          fail($sformatf("tracker %0d (%s) beat %0d: %s %s, expected %s %s", t, plan_op[t].name(), b,
                         flit_status[t][b].name(), flit_state[t][b].name(), status[b].name(),
                         state[b].name()));
        end
      end
    endfunction

    function automatic void check_no_flits(int unsigned t);
      for (int unsigned b = 0; b < 2; b++) begin
        if (flit_count[t][b] != 0) begin
          fail($sformatf("tracker %0d (%s) sent %0d flits of beat %0d", t, plan_op[t].name(),
                         flit_count[t][b], b));
        end
      end
    endfunction

    function automatic void check_order(int unsigned t, string what, int unsigned early,
                                        int unsigned late);
      if (!(early != 0 && late != 0 && early < late)) begin
        fail($sformatf("tracker %0d (%s): %s (%0d, %0d)", t, plan_op[t].name(), what, early, late));
      end
    endfunction

    function automatic void check_free_window(int unsigned t, string what, int unsigned event_time,
                                              int unsigned slack);
      if (!freed[t] || time_free[t] < event_time || time_free[t] > event_time + slack) begin
        fail($sformatf("tracker %0d (%s) freed at %0d, expected within %0d of %s at %0d", t,
                       plan_op[t].name(), time_free[t], slack, what, event_time));
      end
    endfunction

    // The end point: the tracker frees within a few cycles of the flow's last event, or of its
    // filter update when the update channel held that back.
    function automatic void check_end(int unsigned t, string what, int unsigned event_time);
      if (!(event_time != 0 && freed[t] && time_free[t] > event_time &&
            time_free[t] <= later(event_time, time_update[t]) + END_SLACK)) begin
        fail($sformatf("tracker %0d (%s) %s: event at %0d, free at %0d", t, plan_op[t].name(),
                       what, event_time, time_free[t]));
      end
    endfunction

    function automatic int unsigned later(int unsigned first, int unsigned second);
      return (first > second) ? first : second;
    endfunction

    function automatic void uniform(output mkc_fab_status_e status[2], output mkc_chi_state_e state[2],
                                    input mkc_fab_status_e one_status, input mkc_chi_state_e one_state);
      for (int unsigned b = 0; b < 2; b++) begin
        status[b] = one_status;
        state[b]  = one_state;
      end
    endfunction

    `include "dv/unit/home_tracker/tb_home_tracker_flows.svh"

  endclass

  flow_runner run = new();

  // MAIN RESET
  // Reset lands between two edges in the middle of whatever is in flight. Every model queue
  // is emptied with it, because nothing in flight is answered after reset.
  task automatic main_reset(int unsigned length);
    @(posedge clk);
    #1;
    rst_n            = 1'b0;
    in_tk_link_abort = 1'b0;
    in_all_link_down = 1'b0;
    alloc_queue.delete();
    load_queue.delete();
    done_queue.delete();
    beat_queue.delete();
    b_queue.delete();
    written_queue.delete();
    ack_queue.delete();
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      pending_q[t]  = '0;
      held_read[t]  = 1'b0;
      held_write[t] = 1'b0;
    end
    repeat (length) begin
      @(posedge clk);
      #1;
      check_quiet("in reset", 1'b1);
    end
    rst_n = 1'b1;
    repeat (2 * 256 + NUM_TRACKERS) begin
      @(posedge clk);
      #1;
      check_quiet("after reset", 1'b1);
    end
  endtask

  // Every tracker idle, nothing wanted, picked, freed or logged. The answered bit of an idle
  // tracker is stale by design, because the ingress looks at it only for busy trackers.
  function automatic void check_quiet(string when, bit after_reset);
    string noisy;
    noisy = "";
    if (tk_mem_command_q.valid) noisy = {noisy, " memory command"};
    if (tk_pl_sf_write_q.valid) noisy = {noisy, " filter update"};
    if (tk_all_free != '0) noisy = {noisy, " free"};
    if (!tk_in_link_clean) noisy = {noisy, " link busy"};
    if (tk_in_data_expected_q != '0) noisy = {noisy, " data expected"};
    if (tk_in_ack_expected_q != '0) noisy = {noisy, " acknowledge expected"};
    if (after_reset && tk_in_answered_q != '0) noisy = {noisy, " answered"};
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (u_dut.status[t].busy) noisy = {noisy, $sformatf(" tracker %0d busy", t)};
      if (tk_all_want_q[t].grant | tk_all_want_q[t].completion | tk_all_want_q[t].data |
          tk_all_want_q[t].data_bypass) begin
        noisy = {noisy, $sformatf(" tracker %0d wants", t)};
      end
    end
    for (int unsigned e = 0; e < TK_ERR_PORTS; e++) begin
      if (tk_rg_err[e].valid) noisy = {noisy, " error record"};
    end
    if (noisy != "") begin
      fail($sformatf("tracker unit not quiet %s:%s", when, noisy));
    end
  endfunction

  task automatic concurrent_round();
    accept_percent       = 30 + $urandom_range(70);
    memory_ready_percent = 30 + $urandom_range(70);
    update_ready_percent = 30 + $urandom_range(70);
    fork
      run.random_home_flow(0);
      run.random_home_flow(1);
      run.random_home_flow(2);
      run.random_home_flow(3);
      run.random_write_flow(WRITE_BASE + 0);
      run.random_write_flow(WRITE_BASE + 1);
      run.random_write_flow(WRITE_BASE + 2);
      run.random_write_flow(WRITE_BASE + 3);
    join
  endtask

  // SEQUENCE
  int unsigned rounds;

  initial begin
    finished             = 1'b0;
    failures             = 0;
    rst_n                = 1'b0;
    in_tk_link_abort     = 1'b0;
    in_all_link_down     = 1'b0;
    rg_tk_snoop_timeout  = SNOOP_TIMEOUT_RESET;
    rg_tk_mem_timeout    = MEM_TIMEOUT_RESET;
    rg_tk_req_timeout    = REQ_TIMEOUT_RESET;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 40;
    end
    void'($urandom(seed));
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      line_q[t]        = '0;
      pending_q[t]     = '0;
      plan_op[t]       = HN_OP_READ_SHARED;
      plan_port[t]     = NO_PORT;
      plan_tag[t]      = '0;
      allocs_issued[t] = 0;
      loads_issued[t]  = 0;
      default_plan(t);
      clear_records(t);
    end
    if (HOME_TRACKERS < 8 || IO_WRITE_TRACKERS < 8) begin
      fail("the flows need eight home and eight bridge write trackers");
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // CACHING REQUESTS
    // With one CPU port no other agent can hold a line, so the flows that need one are left out.
    run.flow_read_shared_alone(0, 0, 8'h10);
    run.flow_read_unique_miss(4, 0, 8'h14);
    run.flow_read_unique_waiting(5, 1, 8'h19);
    run.flow_clean_unique_holder(0, 1, 8'h20, 1'b0);
    run.flow_write_back_holder(3, 0, 8'h23, FAB_OK);
    run.flow_write_back_holder(4, 1, 8'h24, FAB_DATA_ERR);
    run.flow_write_back_holder(4, 1, 8'h24, FAB_NONDATA_ERR);
    run.flow_give_up_nonholder(7, 0, 8'h27, HN_OP_EVICT, 1'b0);
    run.flow_give_up_nonholder(6, 0, 8'h26, HN_OP_WRITE_BACK, 1'b0);
    if (!SOLO) begin
      run.flow_read_shared_owner(1, 1, 8'h11, 1'b1, FAB_OK);
      run.flow_read_shared_owner(2, 2, 8'h12, 1'b0, FAB_OK);
      run.flow_read_shared_shared(3, 3, 8'h13);
      run.flow_read_unique_shared(5, 1, 8'h15, 1'b0);
      run.flow_read_unique_shared(5, 1, 8'h15, 1'b1);
      run.flow_read_unique_owner(6, 2, 8'h16, 1'b1);
      run.flow_read_unique_owner(7, 3, 8'h17, 1'b0);
      run.flow_clean_unique_holder(1, 2, 8'h21, 1'b1);
      run.flow_clean_unique_nonholder(2, 3, 8'h22);
      run.flow_evict_holder(5, 2, 8'h25);
      run.flow_give_up_nonholder(6, 3, 8'h26, HN_OP_WRITE_BACK, 1'b1);
      run.flow_give_up_nonholder(7, 0, 8'h27, HN_OP_EVICT, 1'b1);
    end

    // BRIDGE READS AND WRITES
    run.flow_snapshot_owner(0, 8'h30, 1'b1);
    run.flow_snapshot_owner(1, 8'h31, 1'b0);
    run.flow_bridge_read(2, 8'h32, HN_OP_RD_SNAPSHOT);
    run.flow_bridge_read(3, 8'h33, HN_OP_RD_NOSNOOP);
    run.flow_bridge_write(WRITE_BASE + 0, 8'h00, HN_OP_WR_FULL, '0, 1'b0, 1'b0, 1'b1, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 1, 8'h01, HN_OP_WR_PARTIAL, agent(1), 1'b1, 1'b1, 1'b1,
                          1'b0);
    run.flow_bridge_write(WRITE_BASE + 2, 8'h02, HN_OP_WR_PARTIAL, agent(0) | agent(2), 1'b0,
                          1'b0, 1'b1, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 3, 8'h03, HN_OP_WR_NOSNOOP, agent(3), 1'b1, 1'b0, 1'b1,
                          1'b0);
    run.flow_bridge_write(WRITE_BASE + 4, 8'h04, HN_OP_WR_FULL, agent(2), 1'b1, 1'b1, 1'b0, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 5, 8'h05, HN_OP_WR_PARTIAL, '0, 1'b0, 1'b0, 1'b0, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 6, 8'h06, HN_OP_WR_FULL, agent(0), 1'b1, 1'b1, 1'b1, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 7, 8'h07, HN_OP_WR_FULL, '0, 1'b0, 1'b0, 1'b1, 1'b1);
    run.flow_bridge_write(WRITE_BASE + 0, 8'h18, HN_OP_WR_PARTIAL, agent(1), 1'b1, 1'b1, 1'b1,
                          1'b1);
    run.flow_bridge_write(WRITE_BASE + 1, 8'h19, HN_OP_WR_NOSNOOP, '0, 1'b0, 1'b0, 1'b0, 1'b1);

    // BACK-INVALIDATION
    run.flow_eviction(4, 1, 8'h40, 0, 1'b1, FAB_OK);
    run.flow_eviction(5, 2, 8'h41, 1 % EVICT_TRACKERS, 1'b0, FAB_OK);

    // MEMORY ERRORS AND POISON
    // A failing B is only logged, except for a WriteBack, whose completion carries it.
    run.flow_read_errors(6, 0, 8'h50, FAB_DATA_ERR, 1'b0);
    run.flow_read_errors(7, 1, 8'h51, FAB_NONDATA_ERR, 1'b0);
    run.flow_read_errors(0, 2, 8'h52, FAB_OK, 1'b1);
    run.flow_read_errors(1, 3, 8'h53, FAB_NONDATA_ERR, 1'b1);
    run.flow_bridge_read_errors(2, 8'h54, HN_OP_RD_NOSNOOP, FAB_DATA_ERR, 1'b1);
    run.flow_bridge_read_errors(3, 8'h55, HN_OP_RD_SNAPSHOT, FAB_NONDATA_ERR, 1'b0);
    run.flow_bridge_write(WRITE_BASE + 2, 8'h1A, HN_OP_WR_FULL, '0, 1'b0, 1'b0, 1'b1, 1'b0,
                          FAB_DATA_ERR);
    run.flow_bridge_write(WRITE_BASE + 3, 8'h1B, HN_OP_WR_PARTIAL, agent(2), 1'b1, 1'b1, 1'b0,
                          1'b0, FAB_NONDATA_ERR);
    run.flow_eviction(4, 3, 8'h42, 0, 1'b1, FAB_DATA_ERR);
    if (!SOLO) begin
      run.flow_read_shared_owner(5, 0, 8'h56, 1'b1, FAB_NONDATA_ERR);
    end

    // TIMEOUTS
    run.flow_memory_timeout_read(2, 0, 8'h61);
    run.flow_write_b_timeout(WRITE_BASE + 0, 8'h08);
    run.flow_write_back_timeouts(3, 1, 8'h62, 1'b1);
    run.flow_write_back_timeouts(4, 2, 8'h63, 1'b0);
    run.flow_write_snoop_timeout(WRITE_BASE + 1, 8'h09);
    run.flow_evict_snoop_timeout(6, 0, 8'h65, 1 % EVICT_TRACKERS);
    run.flow_ack_timeout(7, 1, 8'h66);
    if (!SOLO) begin
      run.flow_snoop_timeout_read(1, 3, 8'h60, 1'b1);
      run.flow_snoop_timeout_read(2, 0, 8'h68, 1'b0);
      run.flow_read_shared_write_timeout(5, 3, 8'h64);
      run.flow_snoop_timeout_clean_unique(0, 2, 8'h67);
    end

    // LINK RESET IN EVERY PHASE OF A SNOOPING WRITE
    run.flow_link_write(WRITE_BASE + 2, 8'h0A, LINK_WAITING);
    run.flow_link_write(WRITE_BASE + 3, 8'h0B, LINK_SNOOPING_DIRTY);
    run.flow_link_write(WRITE_BASE + 4, 8'h0C, LINK_SNOOPING_CLEAN);
    run.flow_link_write(WRITE_BASE + 5, 8'h0D, LINK_COMPLETED_DIRTY);
    run.flow_link_write(WRITE_BASE + 6, 8'h0E, LINK_COMPLETED_CLEAN);
    run.flow_link_write(WRITE_BASE + 7, 8'h0F, LINK_ACKNOWLEDGED);
    run.flow_link_write(WRITE_BASE + 0, 8'h1C, LINK_ABORTED_DIRTY);
    run.flow_link_read(7, 8'h70, 1'b0);
    run.flow_link_read(0, 8'h71, 1'b1);
    // A caching request runs through a link reset untouched.
    fork
      run.flow_link_write(WRITE_BASE + 0, 8'h10, LINK_SNOOPING_DIRTY);
      run.flow_read_unique_miss(1, 0, 8'h72);
    join

    // CONCURRENT FLOWS
    for (int unsigned round = 0; round < rounds; round++) begin
      concurrent_round();
    end

    // RESET IN THE MIDDLE OF TRAFFIC
    for (int unsigned round = 0; round < 4; round++) begin
      fork
        concurrent_round();
        run.wait_cycles(10 + $urandom_range(150));
      join_any
      disable fork;
      main_reset(1 + $urandom_range(3));
      concurrent_round();
    end

    run.wait_cycles(20);
    check_quiet("at the end", 1'b0);
    finished = 1'b1;
  end

endmodule
