// Home, bridge write and eviction trackers, one state machine each, with their timeouts.
module mkc_hn_tracker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // PIPELINE
  input  mkc_hn_alloc_t           pl_tk_alloc,
  input  mkc_hn_load_t            pl_tk_load,
  output mkc_hn_sf_write_t        tk_pl_sf_write_q,
  input  logic                    pl_tk_sf_write_ready_q,
  output logic [NUM_TRACKERS-1:0] tk_all_free,
  input  mkc_line_addr_t          pl_all_line_q [NUM_TRACKERS],

  // INGRESS
  input  mkc_hn_ack_t             in_tk_ack,
  input  logic                    in_tk_link_abort,
  input  logic                    in_all_link_down,
  output logic                    tk_in_link_clean,
  output logic [NUM_TRACKERS-1:0] tk_in_answered_q,
  output logic [NUM_TRACKERS-1:0] tk_in_data_expected_q,
  output logic [NUM_TRACKERS-1:0] tk_in_ack_expected_q,

  // SNOOP UNIT
  input  mkc_hn_snoop_done_t      sn_tk_done,
  input  mkc_hn_presence_t        sn_tk_pending_q [NUM_TRACKERS],  // responses or data missing

  // DATA BUFFER
  input  mkc_hn_dbuf_written_t    dt_all_written,

  // MEMORY PORT
  output mkc_hn_mem_command_t     tk_mem_command_q,  // held until taken
  input  logic                    mem_tk_ready,
  input  mkc_hn_mem_done_t        mem_tk_read_done,  // last R beat, worst status of the burst
  input  mkc_hn_mem_done_t        mem_tk_write_done,
  input  mkc_hn_mem_beat_t        mem_all_r_q,
  input  logic [POISON_W-1:0]     mem_all_r_poison_q,

  // EGRESS
  output mkc_hn_tx_want_t         tk_all_want_q [NUM_TRACKERS],
  input  logic [NUM_TRACKERS-1:0] eg_tk_grant_sent,
  input  logic [NUM_TRACKERS-1:0] eg_tk_completion_sent,
  input  logic [NUM_TRACKERS-1:0] eg_tk_data_sent,   // one flit

  // REGISTERS
  input  logic [TIMEOUT_W-1:0]    rg_tk_snoop_timeout,
  input  logic [TIMEOUT_W-1:0]    rg_tk_mem_timeout,
  input  logic [TIMEOUT_W-1:0]    rg_tk_req_timeout,
  output mkc_hn_err_event_t       tk_rg_err [TK_ERR_PORTS]
);

  localparam int unsigned WRITE_BASE = HOME_TRACKERS;
  localparam int unsigned EVICT_BASE = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned INDEX_W = $clog2(NUM_TRACKERS);
  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_port_mask(NUM_CPU_PORTS);

  localparam mkc_hn_tx_want_t EVICT_WANT = '{
      grant: 1'b0,
      completion: 1'b0,
      completion_status: FAB_OK,
      data: 1'b0,
      data_bypass: 1'b0,
      data_beat: 1'b0,
      data_status: FAB_OK,
      data_state: CHI_STATE_S,
      port: NO_PORT,
      tag: '0
  };

  localparam int unsigned ERR_READ = 0;
  localparam int unsigned ERR_WRITE = 1;
  localparam int unsigned ERR_POISON = 2;
  localparam int unsigned ERR_TIMEOUT = 3;

  function automatic mkc_hn_tracker_t identity(int unsigned flat);
    mkc_hn_tracker_t id;
    if (flat < WRITE_BASE) begin
      id.kind  = HN_KIND_HOME;
      id.index = mkc_hn_index_t'(flat);
    end else if (flat < EVICT_BASE) begin
      id.kind  = HN_KIND_IO_WRITE;
      id.index = mkc_hn_index_t'(flat - WRITE_BASE);
    end else begin
      id.kind  = HN_KIND_EVICT;
      id.index = mkc_hn_index_t'(flat - EVICT_BASE);
    end
    return id;
  endfunction

  // EVENT DECODE
  logic [NUM_TRACKERS-1:0]   alloc_hit;
  logic [NUM_TRACKERS-1:0]   load_hit;
  logic [NUM_TRACKERS-1:0]   ack_hit;
  logic [NUM_TRACKERS-1:0]   snoop_done_hit;
  logic [NUM_TRACKERS-1:0]   written_hit;
  logic [NUM_TRACKERS-1:0]   beat_hit;
  logic [NUM_TRACKERS-1:0]   read_done_hit;
  logic [NUM_TRACKERS-1:0]   write_done_hit;
  logic [NUM_TRACKERS-1:0]   mem_picked;
  logic [NUM_TRACKERS-1:0]   mem_taken;
  logic [NUM_TRACKERS-1:0]   update_picked;
  logic [NUM_TRACKERS-1:0]   update_taken;
  logic [NUM_TRACKERS-1:0]   leave_grant;
  mkc_hn_phases_t            timeout_hit [NUM_TRACKERS];
  logic [EVICT_TRACKERS-1:0] evict_start;
  logic [EVICT_TRACKERS-1:0] evict_released;

  // TRACKER OUTPUTS
  mkc_hn_mem_want_t          mem_want [NUM_TRACKERS];
  mkc_hn_update_want_t       update_want [NUM_TRACKERS];
  mkc_hn_tracker_status_t    status [NUM_TRACKERS];
  mkc_hn_phases_t            phase_open [NUM_TRACKERS];
  mkc_hn_phases_t            phase_arm [NUM_TRACKERS];
  mkc_hn_phases_t            timeout_taken [NUM_TRACKERS];

  // DEADLINES
  logic                      fire_valid;
  logic [INDEX_W-1:0]        fire_index;
  mkc_hn_phases_t            fire_phases;
  mkc_hn_phases_t            slot_free;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_decode
    localparam mkc_hn_tracker_t ID = identity(i);

    assign alloc_hit[i]      = pl_tk_alloc.valid & (pl_tk_alloc.id == ID);
    assign load_hit[i]       = pl_tk_load.valid & (pl_tk_load.id == ID);
    assign ack_hit[i]        = in_tk_ack.valid & (in_tk_ack.id == ID);
    assign snoop_done_hit[i] = sn_tk_done.valid & (sn_tk_done.id == ID);
    assign written_hit[i]    = dt_all_written.valid & (dt_all_written.id == ID);
    assign beat_hit[i]       = mem_all_r_q.valid & (mem_all_r_q.id == ID);
    assign read_done_hit[i]  = mem_tk_read_done.valid & (mem_tk_read_done.id == ID);
    assign write_done_hit[i] = mem_tk_write_done.valid & (mem_tk_write_done.id == ID);
    assign mem_taken[i]      = tk_mem_command_q.valid & mem_tk_ready & (tk_mem_command_q.id == ID);
    assign update_taken[i]   = tk_pl_sf_write_q.valid & pl_tk_sf_write_ready_q &
                               (tk_pl_sf_write_q.id == ID);
    assign timeout_hit[i]    = (fire_valid && fire_index == INDEX_W'(i)) ? fire_phases : '0;
  end

  for (genvar k = 0; k < EVICT_TRACKERS; k++) begin : g_evict_start
    assign evict_start[k] = pl_tk_load.valid & pl_tk_load.victim &
                            (pl_tk_load.evict_index == mkc_hn_index_t'(k));
  end

  // HOME TRACKERS
  for (genvar i = 0; i < HOME_TRACKERS; i++) begin : g_home
    mkc_hn_home_tracker #(
      .DATA_WIDTH     (DATA_WIDTH),
      .NUM_CPU_PORTS  (NUM_CPU_PORTS),
      .EVICT_TRACKERS (EVICT_TRACKERS)
    ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_hit       (alloc_hit[i]),
      .alloc           (pl_tk_alloc),
      .load_hit        (load_hit[i]),
      .load            (pl_tk_load),
      .evict_released  (evict_released),
      .update_want     (update_want[i]),
      .update_picked   (update_picked[i]),
      .update_taken    (update_taken[i]),
      .ack_hit         (ack_hit[i]),
      .link_down       (in_all_link_down),
      .leave_grant     (leave_grant[i]),
      .snoop_done_hit  (snoop_done_hit[i]),
      .snoop_done      (sn_tk_done),
      .snoop_pending   (sn_tk_pending_q[i]),
      .written_hit     (written_hit[i]),
      .written         (dt_all_written),
      .mem_want        (mem_want[i]),
      .mem_picked      (mem_picked[i]),
      .mem_taken       (mem_taken[i]),
      .beat_hit        (beat_hit[i]),
      .beat            (mem_all_r_q),
      .read_done_hit   (read_done_hit[i]),
      .write_done_hit  (write_done_hit[i]),
      .write_status    (mem_tk_write_done.status),
      .want_q          (tk_all_want_q[i]),
      .grant_sent      (eg_tk_grant_sent[i]),
      .completion_sent (eg_tk_completion_sent[i]),
      .data_sent       (eg_tk_data_sent[i]),
      .timeout_hit     (timeout_hit[i]),
      .timeout_taken   (timeout_taken[i]),
      .phase_open      (phase_open[i]),
      .phase_arm       (phase_arm[i]),
      .status          (status[i])
    );
  end

  // BRIDGE WRITE TRACKERS
  for (genvar i = WRITE_BASE; i < EVICT_BASE; i++) begin : g_write
    mkc_hn_write_tracker #(
      .NUM_CPU_PORTS(NUM_CPU_PORTS)
    ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_hit       (alloc_hit[i]),
      .alloc           (pl_tk_alloc),
      .load_hit        (load_hit[i]),
      .load            (pl_tk_load),
      .update_want     (update_want[i]),
      .update_picked   (update_picked[i]),
      .update_taken    (update_taken[i]),
      .ack_hit         (ack_hit[i]),
      .ack_commit      (in_tk_ack.commit),
      .link_abort      (in_tk_link_abort),
      .link_down       (in_all_link_down),
      .leave_grant     (leave_grant[i]),
      .snoop_done_hit  (snoop_done_hit[i]),
      .snoop_done      (sn_tk_done),
      .snoop_pending   (sn_tk_pending_q[i]),
      .written_hit     (written_hit[i]),
      .written         (dt_all_written),
      .mem_want        (mem_want[i]),
      .mem_picked      (mem_picked[i]),
      .mem_taken       (mem_taken[i]),
      .write_done_hit  (write_done_hit[i]),
      .want_q          (tk_all_want_q[i]),
      .grant_sent      (eg_tk_grant_sent[i]),
      .completion_sent (eg_tk_completion_sent[i]),
      .timeout_hit     (timeout_hit[i]),
      .timeout_taken   (timeout_taken[i]),
      .phase_open      (phase_open[i]),
      .phase_arm       (phase_arm[i]),
      .status          (status[i])
    );
  end

  // EVICTION TRACKERS
  for (genvar k = 0; k < EVICT_TRACKERS; k++) begin : g_evict
    localparam int unsigned I = EVICT_BASE + k;

    mkc_hn_evict_tracker #(
      .NUM_CPU_PORTS(NUM_CPU_PORTS)
    ) u_tracker (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (evict_start[k]),
      .load           (pl_tk_load),
      .update_want    (update_want[I]),
      .update_picked  (update_picked[I]),
      .update_taken   (update_taken[I]),
      .released       (evict_released[k]),
      .snoop_done_hit (snoop_done_hit[I]),
      .snoop_done     (sn_tk_done),
      .mem_want       (mem_want[I]),
      .mem_picked     (mem_picked[I]),
      .mem_taken      (mem_taken[I]),
      .write_done_hit (write_done_hit[I]),
      .timeout_hit    (timeout_hit[I]),
      .timeout_taken  (timeout_taken[I]),
      .phase_open     (phase_open[I]),
      .phase_arm      (phase_arm[I]),
      .status         (status[I])
    );

    assign tk_all_want_q[I] = EVICT_WANT;
  end

  // STATUS VECTORS
  logic [NUM_TRACKERS-1:0] bridge_busy;
  logic [NUM_TRACKERS-1:0] leave_request;
  logic [NUM_TRACKERS-1:0] read_live;
  logic [NUM_TRACKERS-1:0] write_live;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_status
    assign tk_all_free[i]           = status[i].free;
    assign tk_in_answered_q[i]      = status[i].answered;
    assign tk_in_data_expected_q[i] = status[i].data_expected;
    assign tk_in_ack_expected_q[i]  = status[i].ack_expected;
    assign bridge_busy[i]           = status[i].bridge;
    assign leave_request[i]         = status[i].leave_chain;
    assign read_live[i]             = status[i].read_live;
    assign write_live[i]            = status[i].write_live;
  end

  assign tk_in_link_clean = ~(|bridge_busy);

  // CHAIN LEAVES
  // The link reset frees waiting bridge transactions one per cycle, so the pipeline unlinks
  // at most one waiter per cycle.
  logic [INDEX_W-1:0] unused_leave_index;
  logic               unused_leave_found;

  mkc_find_first #(
    .N(NUM_TRACKERS)
  ) u_leave_pick (
    .req_i    (leave_request),
    .valid_o  (unused_leave_found),
    .onehot_o (leave_grant),
    .index_o  (unused_leave_index)
  );

  // MEMORY COMMAND PICK
  logic                    mem_found;
  logic                    command_load;
  logic [NUM_TRACKERS-1:0] mem_request;
  logic [NUM_TRACKERS-1:0] mem_grant;
  mkc_hn_mem_command_t     command_d;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_mem_request
    assign mem_request[i] = mem_want[i].valid;
  end

  assign command_load = mem_found & (~tk_mem_command_q.valid | mem_tk_ready);
  assign mem_picked   = mem_grant & {NUM_TRACKERS{command_load}};

  mkc_rr_arbiter #(
    .N(NUM_TRACKERS)
  ) u_mem_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (mem_request),
    .take_i  (command_load),
    .valid_o (mem_found),
    .grant_o (mem_grant),
    .index_o ()
  );

  always_comb begin
    command_d = '0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      if (mem_grant[i]) begin
        command_d.id |= identity(i);
        command_d.write |= mem_want[i].write;
        command_d.line_addr |= pl_all_line_q[i];
        command_d.line = mkc_hn_dbuf_line_e'(command_d.line | mem_want[i].line);
        command_d.merge |= mem_want[i].merge;
        command_d.partial |= mem_want[i].partial;
      end
    end
    command_d.valid = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_mem_command_q <= '0;
    end else if (command_load) begin
      tk_mem_command_q <= command_d;
    end else if (mem_tk_ready) begin
      tk_mem_command_q.valid <= 1'b0;
    end
  end

  // FILTER UPDATE PICK
  logic                    update_found;
  logic                    update_load;
  logic [NUM_TRACKERS-1:0] update_request;
  logic [NUM_TRACKERS-1:0] update_grant;
  mkc_hn_sf_write_t        update_d;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_update_request
    assign update_request[i] = update_want[i].valid;
  end

  assign update_load   = update_found & (~tk_pl_sf_write_q.valid | pl_tk_sf_write_ready_q);
  assign update_picked = update_grant & {NUM_TRACKERS{update_load}};

  mkc_rr_arbiter #(
    .N(NUM_TRACKERS)
  ) u_update_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (update_request),
    .take_i  (update_load),
    .valid_o (update_found),
    .grant_o (update_grant),
    .index_o ()
  );

  always_comb begin
    update_d = '0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      if (update_grant[i]) begin
        update_d.id |= identity(i);
        update_d.line_addr |= pl_all_line_q[i];
        update_d.way |= update_want[i].way;
        update_d.entry_valid |= update_want[i].entry_valid;
        update_d.exclusive |= update_want[i].exclusive;
        update_d.presence |= update_want[i].presence & PORT_MASK;
      end
    end
    update_d.valid = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_pl_sf_write_q <= '0;
    end else if (update_load) begin
      tk_pl_sf_write_q <= update_d;
    end else if (pl_tk_sf_write_ready_q) begin
      tk_pl_sf_write_q.valid <= 1'b0;
    end
  end

  // TIMEOUT WHEEL
  mkc_hn_deadlines #(
    .NUM_TRACKERS(NUM_TRACKERS)
  ) u_deadlines (
    .clk               (clk),
    .rst_n             (rst_n),
    .snoop_timeout     (rg_tk_snoop_timeout),
    .memory_timeout    (rg_tk_mem_timeout),
    .requester_timeout (rg_tk_req_timeout),
    .phase_arm         (phase_arm),
    .phase_open        (phase_open),
    .slot_free         (slot_free),
    .fire_valid        (fire_valid),
    .fire_index        (fire_index),
    .fire_phases       (fire_phases)
  );

  // ERROR RECORDS
  // Port and tag are filled here, because a tracker that frees right after its last response
  // no longer shows them in its want record. The line is completed by the registers unit.
  function automatic mkc_hn_err_event_t tracker_event(mkc_hn_err_type_e kind, mkc_hn_tracker_t id,
                                                      mkc_hn_port_t port, mkc_tag_t tag);
    mkc_hn_err_event_t record;
    record              = '0;
    record.valid        = 1'b1;
    record.kind         = kind;
    record.from_tracker = 1'b1;
    record.port         = port;
    record.tag_valid    = (port != NO_PORT);
    record.tag          = (port != NO_PORT) ? tag : '0;
    record.id_valid     = 1'b1;
    record.id           = id;
    record.line_valid   = 1'b1;
    return record;
  endfunction

  mkc_hn_port_t read_port;
  mkc_tag_t     read_tag;
  logic         read_live_hit;
  mkc_hn_port_t write_port;
  mkc_tag_t     write_tag;
  logic         write_live_hit;
  mkc_hn_port_t beat_port;
  mkc_tag_t     beat_tag;
  logic         beat_poison_new;
  logic [NUM_TRACKERS-1:0] burst_poison_q;

  always_comb begin
    read_port       = '0;
    read_tag        = '0;
    read_live_hit   = 1'b0;
    write_port      = '0;
    write_tag       = '0;
    write_live_hit  = 1'b0;
    beat_port       = '0;
    beat_tag        = '0;
    beat_poison_new = 1'b0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      if (read_done_hit[i]) begin
        read_port |= status[i].port;
        read_tag |= status[i].tag;
        read_live_hit |= read_live[i];
      end
      if (write_done_hit[i]) begin
        write_port |= status[i].port;
        write_tag |= status[i].tag;
        write_live_hit |= write_live[i];
      end
      if (beat_hit[i]) begin
        beat_port |= status[i].port;
        beat_tag |= status[i].tag;
        beat_poison_new |= read_live[i] & ~burst_poison_q[i];
      end
    end
  end

  // Poison is counted once per burst, at its first poisoned beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_poison_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
        if (mem_picked[i]) begin
          burst_poison_q[i] <= 1'b0;
        end else if (beat_hit[i] && (|mem_all_r_poison_q)) begin
          burst_poison_q[i] <= 1'b1;
        end
      end
    end
  end

  mkc_hn_err_event_t read_error_q;
  mkc_hn_err_event_t write_error_q;
  mkc_hn_err_event_t poison_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q   <= '0;
      write_error_q  <= '0;
      poison_event_q <= '0;
    end else begin
      read_error_q <= '0;
      if (mem_tk_read_done.valid && mem_tk_read_done.status != FAB_OK && read_live_hit) begin
        read_error_q <= tracker_event(ERR_MEM_READ, mem_tk_read_done.id, read_port, read_tag);
      end
      write_error_q <= '0;
      if (mem_tk_write_done.valid && mem_tk_write_done.status != FAB_OK && write_live_hit) begin
        write_error_q <= tracker_event(ERR_MEM_WRITE, mem_tk_write_done.id, write_port, write_tag);
      end
      poison_event_q <= '0;
      if (mem_all_r_q.valid && (|mem_all_r_poison_q) && beat_poison_new) begin
        poison_event_q <= tracker_event(EVT_MEM_POISON, mem_all_r_q.id, beat_port, beat_tag);
      end
    end
  end

  // TIMEOUT RECORDS
  // One holding slot per phase. The wheel holds while a phase that fires finds its slot
  // full, and the slots drain one record per cycle, snoop first.
  mkc_hn_phases_t          timeout_taken_any;
  logic                    slot_valid_q [PHASES];
  mkc_hn_err_event_t       slot_q [PHASES];
  mkc_hn_phases_t          slot_out;
  mkc_hn_err_event_t       timeout_event_q;
  mkc_hn_tracker_t         fire_id;
  mkc_hn_port_t            fire_port;
  mkc_tag_t                fire_tag;
  logic                    fire_answered;
  mkc_hn_presence_t        fire_missing;

  always_comb begin
    timeout_taken_any = '0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      timeout_taken_any |= timeout_taken[i];
    end
  end

  assign fire_id      = identity(int'(fire_index));
  assign fire_port     = status[fire_index].port;
  assign fire_tag      = status[fire_index].tag;
  assign fire_answered = status[fire_index].answered;
  assign fire_missing = sn_tk_pending_q[fire_index] & PORT_MASK;

  always_comb begin
    slot_out = '0;
    for (int unsigned p = 0; p < PHASES; p++) begin
      if (slot_valid_q[p] && slot_out == '0) begin
        slot_out[p] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < PHASES; p++) begin
      slot_free[p] = ~slot_valid_q[p] | slot_out[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        slot_valid_q[p] <= 1'b0;
        slot_q[p]       <= '0;
      end
      timeout_event_q <= '0;
    end else begin
      timeout_event_q <= '0;
      for (int unsigned p = 0; p < PHASES; p++) begin
        if (slot_out[p]) begin
          timeout_event_q    <= slot_q[p];
          slot_valid_q[p]    <= 1'b0;
        end
        if (timeout_taken_any[p]) begin
          slot_valid_q[p] <= 1'b1;
          slot_q[p]       <= tracker_event(ERR_REQ_TIMEOUT, fire_id, fire_port, fire_tag);
          if (p == PHASE_SNOOP) begin
            slot_q[p].kind     <= ERR_SNP_TIMEOUT;
            slot_q[p].agents   <= fire_missing;
            slot_q[p].answered <= fire_answered;
          end else if (p == PHASE_MEMORY) begin
            slot_q[p].kind     <= ERR_MEM_TIMEOUT;
            slot_q[p].answered <= fire_answered;
          end
        end
      end
    end
  end

  assign tk_rg_err[ERR_READ]    = read_error_q;
  assign tk_rg_err[ERR_WRITE]   = write_error_q;
  assign tk_rg_err[ERR_POISON]  = poison_event_q;
  assign tk_rg_err[ERR_TIMEOUT] = timeout_event_q;

  // UNUSED FIELDS
  logic unused_fields;
  // Eviction trackers have no requester, and bridge writes send no data flits.
  assign unused_fields = ^{unused_leave_index, unused_leave_found, pl_tk_alloc.port,
                           mem_all_r_q.beat, mem_all_r_q.last, mem_all_r_q.status,
                           eg_tk_grant_sent[NUM_TRACKERS-1:EVICT_BASE],
                           eg_tk_completion_sent[NUM_TRACKERS-1:EVICT_BASE],
                           eg_tk_data_sent[NUM_TRACKERS-1:WRITE_BASE],
                           alloc_hit[NUM_TRACKERS-1:EVICT_BASE], load_hit[NUM_TRACKERS-1:EVICT_BASE],
                           ack_hit[NUM_TRACKERS-1:EVICT_BASE], written_hit[NUM_TRACKERS-1:EVICT_BASE],
                           leave_grant[NUM_TRACKERS-1:EVICT_BASE]};

endmodule
