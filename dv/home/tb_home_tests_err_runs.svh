// RUNS OF UNEXPECTED MESSAGES
typedef enum int {
  STRAY_NONE,
  STRAY_TAG_BUSY,          // request on a tag whose transaction is not answered
  STRAY_WRITE_TAG,         // bridge write with a tag of IO_WRITE_TAGS or more
  STRAY_RESEND,            // resend with no credit grant unmatched
  STRAY_OPCODE,            // opcode the port does not define
  STRAY_NO_GRANT,          // WriteBack or write data for a tag with no grant
  STRAY_SNOOP_DATA,        // snoop data naming a tracker with no snoop outstanding
  STRAY_BEYOND_LINE,       // flit after the line's last flit, before the transaction ends
  STRAY_BEAT_ONE,          // beat 1 at 512 bits, grant outstanding
  STRAY_DATA_EARLY,        // snoop data before the snoop response
  STRAY_DATA_UNANNOUNCED,  // snoop data after a response without data
  STRAY_ACK,               // acknowledge with no transaction waiting
  STRAY_SNOOP_RESPONSE,    // snoop response naming a tracker with no snoop outstanding
  STRAY_MEM_R,             // R beat whose ID has no read outstanding
  STRAY_MEM_B              // B whose ID has no write outstanding
} stray_kind_e;

typedef enum int {
  LANE_CPU_REQ,
  LANE_CPU_RSP,
  LANE_CPU_DAT,
  LANE_IO_RD,
  LANE_IO_WR,
  LANE_IO_RSP,
  LANE_IO_DAT,
  LANE_MEM_R,
  LANE_MEM_B
} stray_lane_e;

// Channels: three per CPU port, then the I/O read lane, write lane, response and data, then
// memory R and B.
localparam int STRAY_CHANNELS = 3 * NUM_CPU_PORTS + 6;
localparam int STRAY_IO_CHANNEL = 3 * NUM_CPU_PORTS;
localparam int STRAY_MEM_CHANNEL = 3 * NUM_CPU_PORTS + 4;
localparam int STRAY_CREDIT_DEPTH = 8;
localparam int STRAY_BOUND = 16;  // message at an input port to its status bit
localparam int STRAY_PRE_READ = STRAY_BOUND - 2;  // INT_STATUS read before the clear, from L
localparam int STRAY_SNOOP_ID = 190;  // first tracker identity of the reported case
localparam int STRAY_FREE_TAG = 200;  // agent tags the agent model never uses
localparam int STRAY_SETTLE = 20;

stray_kind_e      stray_plan[STRAY_CHANNELS];
int               stray_length[STRAY_CHANNELS];
int               stray_hold_id[STRAY_CHANNELS];    // tag or tracker a setup left waiting
longint           stray_hold_line[STRAY_CHANNELS];
mkc_hn_tb_chi_txn stray_hold_chi[STRAY_CHANNELS];
mkc_hn_tb_io_txn  stray_hold_io[STRAY_CHANNELS];
int               stray_lines;                      // lines handed out so far
int               stray_rounds;
int               stray_failed_rounds;
bit               stray_irq_watch;
bit               stray_irq_at[longint];

always @(posedge clk) if (stray_irq_watch) stray_irq_at[edge_count] = irq;

function automatic void configure_err_runs_test();
  if (!is_err_runs_test(cfg.test)) return;
  directed_only();
  cfg.agent_poison_percent = 0;
  cfg.mem_arready_percent = 100;
  cfg.mem_awready_percent = 100;
  cfg.mem_wready_percent  = 100;
  cfg.mem_latency_min     = 4;
  cfg.mem_latency_max     = 8;
endfunction

function automatic bit is_err_runs_test(string name);
  return name inside {"err_runs_reported", "err_runs_requests", "err_runs_resend",
                      "err_runs_data", "err_runs_snoop_data", "err_runs_responses"};
endfunction

// Rounds are listed first and run from one loop, because every call of a task that waits is
// inlined into the test's coroutine.
typedef enum int {
  ROUND_ALONE,     // the kind on one channel
  ROUND_BUSY,      // the kind on every channel that carries it, fillers on every other
  ROUND_PAIR,      // snoop data and snoop responses on one CPU port
  ROUND_CREDITED   // fillers on every credited channel
} stray_mode_e;

typedef struct packed {
  stray_mode_e mode;
  stray_kind_e kind;
  stray_lane_e lane;
  int          port;
  int          length;
} stray_round_t;

stray_round_t stray_schedule[$];

task automatic run_err_runs_test();
  string name;
  apb_write(REG_INT_MASK, 32'h0);
  stray_schedule.delete();
  case (cfg.test)
    "err_runs_reported": schedule_reported();
    "err_runs_requests": begin
      schedule_sweep(STRAY_TAG_BUSY);
      schedule_sweep(STRAY_WRITE_TAG);
      schedule_sweep(STRAY_OPCODE);
    end
    "err_runs_resend": schedule_sweep(STRAY_RESEND);
    "err_runs_data": begin
      schedule_sweep(STRAY_NO_GRANT);
      schedule_sweep(STRAY_SNOOP_DATA);
      schedule_sweep(STRAY_BEYOND_LINE);
      if (DATA_WIDTH == 512) schedule_sweep(STRAY_BEAT_ONE);
    end
    "err_runs_snoop_data": begin
      schedule_sweep(STRAY_DATA_EARLY);
      schedule_sweep(STRAY_DATA_UNANNOUNCED);
    end
    "err_runs_responses": begin
      schedule_sweep(STRAY_ACK);
      schedule_sweep(STRAY_SNOOP_RESPONSE);
      schedule_sweep(STRAY_MEM_R);
      schedule_sweep(STRAY_MEM_B);
    end
    default: ;
  endcase
  foreach (stray_schedule[index]) begin
    if (test_done) break;
    name = plan_round(stray_schedule[index]);
    stray_round(name);
  end
  $display("NOTE: %0d rounds of unexpected messages, %0d failed", stray_rounds,
           stray_failed_rounds);
  if (stray_rounds != stray_schedule.size()) begin
    mkc_hn_tb_error($sformatf("%0d of %0d rounds of unexpected messages ran", stray_rounds,
                              stray_schedule.size()));
  end
  wait_idle();
  drain_log();
  check_counters();
endtask

function automatic void schedule(stray_mode_e mode, stray_kind_e kind, stray_lane_e lane,
                                 int port, int length);
  stray_round_t round;
  round.mode   = mode;
  round.kind   = kind;
  round.lane   = lane;
  round.port   = port;
  round.length = length;
  stray_schedule.push_back(round);
endfunction

// THE REPORTED CASE
// Snoop data flits naming trackers 190 to 197 on one CPU port's data channel, then the same with
// unexpected snoop responses on that port's response channel, then all sixteen credited
// channels at once.
function automatic void schedule_reported();
  for (int port = 0; port < NUM_CPU_PORTS; port++) begin
    for (int length = 1; length <= STRAY_CREDIT_DEPTH; length++) begin
      schedule(ROUND_ALONE, STRAY_SNOOP_DATA, LANE_CPU_DAT, port, length);
    end
  end
  for (int port = 0; port < NUM_CPU_PORTS; port++) begin
    for (int length = 1; length <= STRAY_CREDIT_DEPTH; length++) begin
      schedule(ROUND_PAIR, STRAY_SNOOP_DATA, LANE_CPU_DAT, port, length);
    end
  end
  for (int length = 1; length <= STRAY_CREDIT_DEPTH; length++) begin
    schedule(ROUND_CREDITED, STRAY_SNOOP_DATA, LANE_CPU_DAT, 0, length);
  end
endfunction

// SWEEP
// Alone on each channel kind that carries it, the CPU port turning with the run length, then on
// every channel that carries it with every other channel carrying a plain unexpected message.
function automatic void schedule_sweep(stray_kind_e kind);
  for (int lane = int'(LANE_CPU_REQ); lane <= int'(LANE_MEM_B); lane++) begin
    if (!stray_carries(kind, stray_lane_e'(lane))) continue;
    for (int length = 1; length <= STRAY_CREDIT_DEPTH; length++) begin
      schedule(ROUND_ALONE, kind, stray_lane_e'(lane), (length - 1) % NUM_CPU_PORTS, length);
    end
  end
  for (int length = 1; length <= STRAY_CREDIT_DEPTH; length++) begin
    schedule(ROUND_BUSY, kind, LANE_CPU_REQ, 0, length);
  end
endfunction

// Fills the plan of a round and names it.
function automatic string plan_round(stray_round_t round);
  int channel = lane_channel(round.lane, round.port);
  clear_stray_plan();
  case (round.mode)
    ROUND_ALONE: begin
      plan_stray(channel, round.kind, round.length);
      return $sformatf("%s alone on %s, %0d cycles", round.kind.name(), channel_name(channel),
                       round.length);
    end
    ROUND_PAIR: begin
      plan_stray(cpu_channel(round.port, LANE_CPU_DAT), STRAY_SNOOP_DATA, round.length);
      plan_stray(cpu_channel(round.port, LANE_CPU_RSP), STRAY_SNOOP_RESPONSE, round.length);
      return $sformatf("snoop data and snoop responses on CPU port %0d, %0d cycles", round.port,
                       round.length);
    end
    ROUND_CREDITED: begin
      for (int index = 0; index < STRAY_MEM_CHANNEL; index++) begin
        plan_stray(index, stray_filler(stray_lane(index)), round.length);
      end
      return $sformatf("every credited channel, %0d cycles", round.length);
    end
    default: begin
      for (int index = 0; index < STRAY_CHANNELS; index++) begin
        stray_lane_e lane = stray_lane(index);
        plan_stray(index, stray_carries(round.kind, lane) ? round.kind : stray_filler(lane),
                   round.length);
      end
      return $sformatf("%s with every channel busy, %0d cycles", round.kind.name(), round.length);
    end
  endcase
endfunction

// CHANNELS
function automatic int cpu_channel(int port, stray_lane_e lane);
  return 3 * port + int'(lane);
endfunction

function automatic int lane_channel(stray_lane_e lane, int port);
  if (lane <= LANE_CPU_DAT) return cpu_channel(port, lane);
  return STRAY_IO_CHANNEL + int'(lane) - int'(LANE_IO_RD);
endfunction

function automatic stray_lane_e stray_lane(int channel);
  if (channel < STRAY_IO_CHANNEL) return stray_lane_e'(channel % 3);
  return stray_lane_e'(int'(LANE_IO_RD) + channel - STRAY_IO_CHANNEL);
endfunction

function automatic int channel_port(int channel);
  if (channel < STRAY_IO_CHANNEL) return channel / 3;
  if (channel < STRAY_MEM_CHANNEL) return IO_PORT;
  return MEM_PORT;
endfunction

function automatic string channel_name(int channel);
  case (stray_lane(channel))
    LANE_CPU_REQ: return $sformatf("cpu_rxreq[%0d]", channel / 3);
    LANE_CPU_RSP: return $sformatf("cpu_rxrsp[%0d]", channel / 3);
    LANE_CPU_DAT: return $sformatf("cpu_rxdat[%0d]", channel / 3);
    LANE_IO_RD:   return "io_rxreq_rd";
    LANE_IO_WR:   return "io_rxreq_wr";
    LANE_IO_RSP:  return "io_rxrsp";
    LANE_IO_DAT:  return "io_rxdat";
    LANE_MEM_R:   return "mem_r";
    default:      return "mem_b";
  endcase
endfunction

// A memory response counts at its handshake.
function automatic bit channel_valid(int channel);
  int port = channel / 3;
  case (stray_lane(channel))
    LANE_CPU_REQ: return cpu_rxreq_valid[port];
    LANE_CPU_RSP: return cpu_rxrsp_valid[port];
    LANE_CPU_DAT: return cpu_rxdat_valid[port];
    LANE_IO_RD:   return io_rxreq_rd_valid;
    LANE_IO_WR:   return io_rxreq_wr_valid;
    LANE_IO_RSP:  return io_rxrsp_valid;
    LANE_IO_DAT:  return io_rxdat_valid;
    LANE_MEM_R:   return mem_rvalid && mem_rready;
    default:      return mem_bvalid && mem_bready;
  endcase
endfunction

function automatic bit stray_carries(stray_kind_e kind, stray_lane_e lane);
  case (kind)
    STRAY_TAG_BUSY, STRAY_RESEND, STRAY_OPCODE: return lane inside {LANE_CPU_REQ, LANE_IO_RD,
                                                                    LANE_IO_WR};
    STRAY_WRITE_TAG: return lane == LANE_IO_WR;
    STRAY_NO_GRANT, STRAY_BEYOND_LINE, STRAY_BEAT_ONE: return lane inside {LANE_CPU_DAT,
                                                                           LANE_IO_DAT};
    STRAY_SNOOP_DATA, STRAY_DATA_EARLY, STRAY_DATA_UNANNOUNCED: return lane == LANE_CPU_DAT;
    STRAY_ACK: return lane inside {LANE_CPU_RSP, LANE_IO_RSP};
    STRAY_SNOOP_RESPONSE: return lane == LANE_CPU_RSP;
    STRAY_MEM_R: return lane == LANE_MEM_R;
    STRAY_MEM_B: return lane == LANE_MEM_B;
    default: return 0;
  endcase
endfunction

// The unexpected message of each channel that needs no transaction open.
function automatic stray_kind_e stray_filler(stray_lane_e lane);
  case (lane)
    LANE_CPU_REQ: return STRAY_OPCODE;
    LANE_CPU_RSP: return STRAY_SNOOP_RESPONSE;
    LANE_CPU_DAT: return STRAY_SNOOP_DATA;
    LANE_IO_RD:   return STRAY_OPCODE;
    LANE_IO_WR:   return STRAY_WRITE_TAG;
    LANE_IO_RSP:  return STRAY_ACK;
    LANE_IO_DAT:  return STRAY_NO_GRANT;
    LANE_MEM_R:   return STRAY_MEM_R;
    default:      return STRAY_MEM_B;
  endcase
endfunction

function automatic void clear_stray_plan();
  foreach (stray_plan[channel]) begin
    stray_plan[channel]      = STRAY_NONE;
    stray_length[channel]    = 0;
    stray_hold_id[channel]   = -1;
    stray_hold_line[channel] = -1;
    stray_hold_chi[channel]  = null;
    stray_hold_io[channel]   = null;
  end
endfunction

function automatic void plan_stray(int channel, stray_kind_e kind, int length);
  stray_plan[channel]   = kind;
  stray_length[channel] = length;
endfunction

// LINES, TAGS AND IDS
// Every setup takes lines of its own, spread over the sets.
function automatic longint stray_line();
  int index = stray_lines++;
  return known_line((40 + index) % SF_SETS, 50 + index / SF_SETS);
endfunction

// Write tags from the top and read tags from the top of the read range, skipping open ones.
function automatic int free_io_tag(bit is_write, int index);
  int first = is_write ? 0 : IO_WRITE_TAGS;
  int count = is_write ? IO_WRITE_TAGS : cfg.io_read_tags;
  int skipped = 0;
  for (int offset = count - 1; offset >= 0; offset--) begin
    if (bridge.txns.exists(first + offset)) continue;
    if (skipped++ == index % (count - 2)) return first + offset;
  end
  return first;
endfunction

function automatic bit memory_id_open(int id);
  foreach (memory.reads[position]) if (memory.reads[position].id == id) return 1;
  foreach (memory.writes[position]) if (memory.writes[position].id == id) return 1;
  foreach (memory.aw_open[position]) if (memory.aw_open[position].id == id) return 1;
  return 0;
endfunction

// Home and bridge write tracker identities from the top of each pool, in turn.
function automatic int free_memory_id(int index);
  int skipped = 0;
  for (int offset = 0; offset < HOME_TRACKERS; offset++) begin
    int id = (index % 2 == 0) ? HOME_TRACKERS - 1 - offset :
        (1 << 7) | (IO_WRITE_TRACKERS - 1 - offset);
    if (memory_id_open(id)) continue;
    if (skipped++ == index / 2) return id;
  end
  return 0;
endfunction

function automatic bit memory_has_read(longint line);
  foreach (memory.reads[position]) if (memory.reads[position].line == line) return 1;
  return 0;
endfunction

function automatic bit memory_has_write(longint line);
  foreach (memory.writes[position]) if (memory.writes[position].line == line) return 1;
  return 0;
endfunction

// A row of a line, beat and last as an agent sends them.
function automatic void agent_flit(int port, mkc_chi_txdat_e kind, int id, int beat, bit last);
  mkc_chi_wdat_t message;
  message.kind  = kind;
  message.slice = mkc_slice_t'(cfg.slice_id);
  message.id    = mkc_hn_id_t'(id);
  message.beat  = beat[0];
  message.last  = last;
  agents[port].injected_flits.push_back(message);
endfunction

function automatic void bridge_flit(int tag, int beat, bit last);
  mkc_fab_wdat_t message;
  message.slice = mkc_slice_t'(cfg.slice_id);
  message.tag   = mkc_tag_t'(tag);
  message.beat  = beat[0];
  message.last  = last;
  bridge.injected_flits.push_back(message);
endfunction

// MESSAGES
function automatic void queue_stray(int channel, int index);
  stray_kind_e kind = stray_plan[channel];
  int          port = channel / 3;
  int          row = index % cfg.rows_per_line;
  bit          last = (row == cfg.rows_per_line - 1);
  case (stray_lane(channel))
    LANE_CPU_REQ: begin
      case (kind)
        STRAY_TAG_BUSY: agents[port].inject_request(CHI_READ_SHARED, stray_hold_id[channel],
                                                    stray_line());
        STRAY_RESEND: agents[port].inject_request(CHI_READ_SHARED, STRAY_FREE_TAG + index,
                                                  stray_line(), 1);
        default: agents[port].inject_request(5 + index % 3, STRAY_FREE_TAG + index, stray_line());
      endcase
    end
    LANE_CPU_RSP: begin
      if (kind == STRAY_ACK) agents[port].inject_response(CHI_COMP_ACK, STRAY_FREE_TAG + index, 0);
      else agents[port].inject_response(CHI_SNOOP_RESP, STRAY_SNOOP_ID + index, 0);
    end
    LANE_CPU_DAT: begin
      case (kind)
        STRAY_NO_GRANT: agent_flit(port, CHI_WB_DATA, STRAY_FREE_TAG + index, row, last);
        STRAY_BEYOND_LINE: agent_flit(port, CHI_WB_DATA, stray_hold_id[channel], row, last);
        STRAY_BEAT_ONE: agent_flit(port, CHI_WB_DATA, stray_hold_id[channel], 1, index % 2 == 0);
        STRAY_DATA_EARLY, STRAY_DATA_UNANNOUNCED: begin
          agent_flit(port, CHI_SNOOP_DATA, stray_hold_id[channel], row, last);
        end
        default: agent_flit(port, CHI_SNOOP_DATA, STRAY_SNOOP_ID + index, row, last);
      endcase
    end
    LANE_IO_RD: begin
      case (kind)
        STRAY_TAG_BUSY: bridge.inject_request(0, FAB_RD_SNAPSHOT, stray_hold_id[channel],
                                              stray_line());
        STRAY_RESEND: bridge.inject_request(0, FAB_RD_SNAPSHOT, free_io_tag(0, index),
                                            stray_line(), 1);
        default: bridge.inject_request(0, 5 + index % 3, free_io_tag(0, index), stray_line());
      endcase
    end
    LANE_IO_WR: begin
      case (kind)
        STRAY_TAG_BUSY: bridge.inject_request(1, FAB_WR_FULL, stray_hold_id[channel],
                                              stray_line());
        STRAY_RESEND: bridge.inject_request(1, FAB_WR_FULL, free_io_tag(1, index), stray_line(),
                                            1);
        STRAY_OPCODE: bridge.inject_request(1, 5 + index % 3, free_io_tag(1, index), stray_line());
        default: bridge.inject_request(1, FAB_WR_FULL, 255 - index, stray_line());
      endcase
    end
    LANE_IO_RSP: bridge.inject_ack(free_io_tag(1, index), index % 2);
    LANE_IO_DAT: begin
      case (kind)
        STRAY_BEYOND_LINE: bridge_flit(stray_hold_id[channel], row, last);
        STRAY_BEAT_ONE: bridge_flit(stray_hold_id[channel], 1, index % 2 == 0);
        default: bridge_flit(free_io_tag(1, index), row, last);
      endcase
    end
    LANE_MEM_R: memory.inject_r(free_memory_id(index));
    default: memory.inject_b(free_memory_id(index));
  endcase
endfunction

// SETUPS
// Some messages are unexpected only next to a transaction in a given phase. A setup opens
// that transaction in up to three steps, each started on every channel and then awaited.
function automatic bit needs_setup(stray_kind_e kind);
  return kind inside {STRAY_TAG_BUSY, STRAY_BEYOND_LINE, STRAY_BEAT_ONE, STRAY_DATA_EARLY,
                      STRAY_DATA_UNANNOUNCED};
endfunction

function automatic void start_setup(int channel, int step);
  stray_lane_e lane = stray_lane(channel);
  int          port = channel / 3;
  longint      line = stray_hold_line[channel];
  if (step == 0) begin
    line = stray_line();
    stray_hold_line[channel] = line;
  end
  case (stray_plan[channel])
    STRAY_TAG_BUSY: begin
      if (step != 0) return;
      if (lane == LANE_IO_WR) begin
        bridge.data_held = 1;
        stray_hold_io[channel] = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1);
      end else begin
        memory.hold_line(line);
        if (lane == LANE_IO_RD) stray_hold_io[channel] = bridge.read_line(line, FAB_RD_SNAPSHOT);
        else stray_hold_chi[channel] = agents[port].request(line, CHI_READ_SHARED);
      end
    end
    STRAY_BEYOND_LINE, STRAY_BEAT_ONE: begin
      if (lane == LANE_IO_DAT) begin
        if (step != 0) return;
        if (stray_plan[channel] == STRAY_BEYOND_LINE) bridge.acks_held = 1;
        else bridge.data_held = 1;
        stray_hold_io[channel] = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1);
      end else if (step == 0) begin
        stray_hold_chi[channel] = agents[port].request(line, CHI_READ_UNIQUE);
      end else if (step == 1) begin
        agents[port].store(cycle, line);
        if (stray_plan[channel] == STRAY_BEYOND_LINE) memory.hold_line(line);
        else agents[port].data_held = 1;
        stray_hold_chi[channel] = agents[port].request(line, CHI_WRITE_BACK);
      end
    end
    STRAY_DATA_EARLY, STRAY_DATA_UNANNOUNCED: begin
      if (step == 0) begin
        stray_hold_chi[channel] = agents[port].request(line, CHI_READ_SHARED);
      end else if (step == 1) begin
        agents[port].snoop_notes.delete();
        agents[port].note_snoops = 1;
        agents[port].snoops_held = 1;
        if (stray_plan[channel] == STRAY_DATA_UNANNOUNCED) memory.hold_line(line);
        stray_hold_io[channel] = bridge.read_line(line, FAB_RD_SNAPSHOT);
      end else if (stray_plan[channel] == STRAY_DATA_UNANNOUNCED) begin
        agents[port].snoops_held = 0;
      end
    end
    default: ;
  endcase
endfunction

// The phase each step waits for.
function automatic bit setup_reached(int channel, int step);
  stray_lane_e      lane = stray_lane(channel);
  int               port = channel / 3;
  longint           line = stray_hold_line[channel];
  mkc_hn_tb_chi_txn txn = stray_hold_chi[channel];
  mkc_hn_tb_io_txn  io_txn = stray_hold_io[channel];
  case (stray_plan[channel])
    STRAY_TAG_BUSY: begin
      if (step != 0) return 1;
      if (lane == LANE_IO_WR) return io_txn.granted;
      return memory_has_read(line);
    end
    STRAY_BEYOND_LINE, STRAY_BEAT_ONE: begin
      if (lane == LANE_IO_DAT) begin
        if (step != 0) return 1;
        return (stray_plan[channel] == STRAY_BEYOND_LINE) ? io_txn.completed : io_txn.granted;
      end
      if (step == 0) return txn.finished;
      if (step == 1) begin
        if (stray_plan[channel] == STRAY_BEAT_ONE) return txn.granted;
        return txn.rows_sent == cfg.rows_per_line && memory_has_write(line);
      end
      return 1;
    end
    STRAY_DATA_EARLY, STRAY_DATA_UNANNOUNCED: begin
      if (step == 0) return txn.finished;
      if (step == 1) return agents[port].snoop_notes.size() > 0;
      if (stray_plan[channel] == STRAY_DATA_EARLY) return 1;
      foreach (agents[port].rsp_queue[position]) begin
        if (agents[port].rsp_queue[position].message.kind == CHI_SNOOP_RESP) return 0;
      end
      return memory_has_read(line);
    end
    default: return 1;
  endcase
endfunction

// What a step leaves for the round: the tag or tracker, and a check of the line's state.
function automatic void setup_done(int channel, int step);
  stray_lane_e lane = stray_lane(channel);
  int          port = channel / 3;
  longint      line = stray_hold_line[channel];
  case (stray_plan[channel])
    STRAY_TAG_BUSY: begin
      stray_hold_id[channel] = (lane == LANE_CPU_REQ) ? stray_hold_chi[channel].tag :
          stray_hold_io[channel].tag;
    end
    STRAY_BEYOND_LINE, STRAY_BEAT_ONE: begin
      if (lane == LANE_IO_DAT) stray_hold_id[channel] = stray_hold_io[channel].tag;
      else if (step == 0) expect_state(port, line, CACHE_UC, "setup ReadUnique");
      else stray_hold_id[channel] = stray_hold_chi[channel].tag;
    end
    STRAY_DATA_EARLY, STRAY_DATA_UNANNOUNCED: begin
      if (step == 0) begin
        expect_state(port, line, CACHE_UC, "setup ReadShared");
      end else if (step == 1) begin
        mkc_hn_tb_snoop_note note = agents[port].snoop_notes[0];
        if (note.message.kind != CHI_SNP_ONCE || longint'(note.message.line_addr) != line) begin
          mkc_hn_tb_error($sformatf(
                          "setup read-snapshot of line 0x%0h: agent %0d got snoop %0d for line 0x%0h",
                          line,
                          port,
                          note.message.kind,
                          note.message.line_addr
                          ));
        end
        stray_hold_id[channel]   = int'(note.message.id);
        agents[port].note_snoops = 0;
        agents[port].snoop_notes.delete();
      end
    end
    default: ;
  endcase
endfunction

task automatic open_setups(string name);
  for (int step = 0; step < 3 && !test_done; step++) begin
    bit pending = 0;
    foreach (stray_plan[channel]) begin
      if (needs_setup(stray_plan[channel]) && stray_length[channel] > 0) begin
        start_setup(channel, step);
        pending = 1;
      end
    end
    if (!pending) return;
    for (int waited = 0; !test_done; waited++) begin
      bit reached = 1;
      foreach (stray_plan[channel]) begin
        if (needs_setup(stray_plan[channel]) && stray_length[channel] > 0 &&
            !setup_reached(channel, step)) begin
          reached = 0;
        end
      end
      if (reached) break;
      if (waited == WAIT_LIMIT) begin
        mkc_hn_tb_error($sformatf("%s: setup step %0d did not finish", name, step));
        return;
      end
      @(posedge clk);
    end
    foreach (stray_plan[channel]) begin
      if (needs_setup(stray_plan[channel]) && stray_length[channel] > 0) setup_done(channel, step);
    end
  end
endtask

// Every hold is let go, and the transactions run to their ends.
task automatic close_setups(string name);
  foreach (stray_plan[channel]) begin
    if (!needs_setup(stray_plan[channel]) || stray_length[channel] == 0) continue;
    if (stray_hold_line[channel] >= 0) memory.release_line(stray_hold_line[channel]);
    if (channel < STRAY_IO_CHANNEL) begin
      agents[channel / 3].snoops_held = 0;
      agents[channel / 3].data_held   = 0;
    end
  end
  bridge.data_held = 0;
  bridge.acks_held = 0;
  for (int waited = 0; !models_idle() && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: the setup transactions did not finish", name));
      dump_state();
      return;
    end
    @(posedge clk);
  end
endtask

// ROUND
// Every channel of the plan carries its run back to back from one cycle, with all its credits
// available. With L the cycle of the last message, an INT_CLEAR in cycle L+17 must leave
// INT_STATUS 0 and irq low, because every event sets its bit within 16 cycles of its message.
// COUNTER[4], and the records popped or lost, grow by one per message.
task automatic stray_round(string name);
  logic [31:0] counter_before;
  logic [31:0] counter_after;
  logic [31:0] lost_before;
  logic [31:0] lost_after;
  logic [31:0] status;
  logic [31:0] rdata;
  bit          slverr;
  int          model_before;
  int          errors_before = mkc_hn_tb_errors;
  int          total = 0;
  int          seen_total = 0;
  int          seen[STRAY_CHANNELS];
  longint      first_at[STRAY_CHANNELS];
  longint      last_at[STRAY_CHANNELS];
  int          port_messages[10];
  int          port_records[10];
  longint      first_cycle = -1;
  longint      last_cycle = -1;
  longint      clear_cycle;
  longint      read_cycle;
  int          popped = 0;
  int          foreign = 0;
  if (test_done) return;
  stray_rounds++;
  foreach (port_messages[port]) begin
    port_messages[port] = 0;
    port_records[port]  = 0;
  end
  foreach (stray_plan[channel]) begin
    seen[channel]     = 0;
    first_at[channel] = -1;
    last_at[channel]  = -1;
    total += stray_length[channel];
    port_messages[channel_port(channel)] += stray_length[channel];
  end

  // quiet home, then the transactions the messages need
  wait_rx_credits(name);
  apb_read(REG_INT_STATUS, status, slverr);
  if (status != 0) mkc_hn_tb_error($sformatf("%s: INT_STATUS 0x%08h before the round", name, status));
  open_setups(name);
  wait_cycles(STRAY_SETTLE);
  wait_rx_credits(name);
  read_counter(EV_PROTOCOL, counter_before);
  apb_read(REG_LOG_OVERFLOW, lost_before, slverr);
  model_before = monitor.ref_model.expected_count[EV_PROTOCOL];

  // every message queued in one step, so every channel starts in the same cycle
  stray_irq_at.delete();
  stray_irq_watch = 1;
  foreach (stray_plan[channel]) begin
    for (int index = 0; index < stray_length[channel]; index++) queue_stray(channel, index);
  end
  for (int waited = 0; waited < 200 && seen_total < total; waited++) begin
    @(posedge clk);
    foreach (stray_plan[channel]) begin
      if (!channel_valid(channel)) continue;
      if (first_at[channel] < 0) first_at[channel] = edge_count;
      last_at[channel] = edge_count;
      seen[channel]++;
      seen_total++;
      if (first_cycle < 0) first_cycle = edge_count;
      last_cycle = edge_count;
    end
  end
  foreach (stray_plan[channel]) begin
    bit credited = stray_lane(channel) < LANE_MEM_R;
    if (seen[channel] != stray_length[channel] || credited && stray_length[channel] > 0 &&
        (first_at[channel] != first_cycle ||
         last_at[channel] - first_at[channel] != stray_length[channel] - 1)) begin
      mkc_hn_tb_error($sformatf(
                      "%s: %s carried %0d messages in cycles %0d to %0d, planned %0d from cycle %0d",
                      name,
                      channel_name(channel),
                      seen[channel],
                      first_at[channel],
                      last_at[channel],
                      stray_length[channel],
                      first_cycle
                      ));
    end
  end

  // INT_CLEAR in cycle L+17, after a read of INT_STATUS when the first bit is due by then
  if (first_cycle + STRAY_BOUND + 1 <= last_cycle + STRAY_PRE_READ) begin
    wait_until_cycle(last_cycle + STRAY_PRE_READ - 3);
    apb_access(0, REG_INT_STATUS, '0, 4'h0, status, slverr, read_cycle);
    if (!status[EV_PROTOCOL]) begin
      mkc_hn_tb_error($sformatf(
                      "%s: INT_STATUS 0x%08h in cycle %0d, %0d cycles after the first message",
                      name,
                      status,
                      read_cycle,
                      read_cycle - first_cycle
                      ));
    end
  end else begin
    wait_until_cycle(last_cycle + STRAY_BOUND - 2);
  end
  apb_access(1, REG_INT_CLEAR, 32'hFFFF, 4'hF, rdata, slverr, clear_cycle);
  if (clear_cycle != last_cycle + STRAY_BOUND + 1) begin
    mkc_hn_tb_error($sformatf("%s: INT_CLEAR in cycle %0d, %0d cycles after the last message",
                              name, clear_cycle, clear_cycle - last_cycle));
  end
  apb_access(0, REG_INT_STATUS, '0, 4'h0, status, slverr, read_cycle);
  if (status != 0) begin
    mkc_hn_tb_error($sformatf(
                    "%s: INT_STATUS 0x%08h in cycle %0d after INT_CLEAR in cycle %0d, messages in cycles %0d to %0d",
                    name,
                    status,
                    read_cycle,
                    clear_cycle,
                    first_cycle,
                    last_cycle
                    ));
  end

  // the setups run out while irq is watched, then every event is counted once
  close_setups(name);
  wait_rx_credits(name);
  wait_until_cycle(last_cycle + 4 * STRAY_BOUND);
  wait_cycles(STRAY_SETTLE);
  stray_irq_watch = 0;
  check_stray_irq(name, first_cycle, last_cycle, clear_cycle);
  read_counter(EV_PROTOCOL, counter_after);
  pop_stray_records(port_records, popped, foreign);
  apb_read(REG_LOG_OVERFLOW, lost_after, slverr);
  if (counter_after - counter_before != total) begin
    mkc_hn_tb_error($sformatf("%s: COUNTER[4] grew by %0d, expected %0d", name,
                              counter_after - counter_before, total));
  end
  if (popped + (lost_after - lost_before) != total) begin
    mkc_hn_tb_error($sformatf("%s: %0d records popped and %0d lost, expected %0d in all", name,
                              popped, lost_after - lost_before, total));
  end
  if (foreign != 0) mkc_hn_tb_error($sformatf("%s: %0d records of other types", name, foreign));
  foreach (port_records[port]) begin
    if (port_records[port] > port_messages[port]) begin
      mkc_hn_tb_error($sformatf("%s: %0d ERR_PROTOCOL records for port %0d, which got %0d messages",
                                name, port_records[port], port, port_messages[port]));
    end
  end
  if (monitor.ref_model.expected_count[EV_PROTOCOL] - model_before != total) begin
    mkc_hn_tb_error($sformatf("%s: the model predicts %0d ERR_PROTOCOL events for %0d messages",
                              name, monitor.ref_model.expected_count[EV_PROTOCOL] - model_before,
                              total));
  end

  // The records were checked here, lost ones included, so the model drops its own.
  monitor.ref_model.expected_log[EV_PROTOCOL].delete();
  apb_write(REG_INT_CLEAR, 32'hFFFF);
  if (mkc_hn_tb_errors != errors_before) stray_failed_rounds++;
  $display("NOTE: round %s: %0d messages in cycles %0d to %0d, COUNTER[4] +%0d, %0d popped, %0d lost, %s",
           name, total, first_cycle, last_cycle, counter_after - counter_before, popped,
           lost_after - lost_before, mkc_hn_tb_errors != errors_before ? "FAILED" : "passed");
endtask

// irq is high from 18 cycles after the first message, because its bit is set by cycle F+16 and
// irq follows one cycle later, until the clear. It is low from two cycles after the clear.
function automatic void check_stray_irq(string name, longint first_cycle, longint last_cycle,
                                        longint clear_cycle);
  longint high_from = first_cycle + STRAY_BOUND + 2;
  longint low_from = clear_cycle + 2;
  foreach (stray_irq_at[at]) begin
    if (at >= high_from && at <= clear_cycle && !stray_irq_at[at]) begin
      mkc_hn_tb_error($sformatf("%s: irq low in cycle %0d, %0d cycles after the first message",
                                name, at, at - first_cycle));
      return;
    end
    if (at >= low_from && stray_irq_at[at]) begin
      mkc_hn_tb_error($sformatf(
                      "%s: irq high in cycle %0d, %0d cycles after the last message and %0d after INT_CLEAR",
                      name,
                      at,
                      at - last_cycle,
                      at - clear_cycle
                      ));
      return;
    end
  end
endfunction

// Pops every record, counting ERR_PROTOCOL records by port and every other record apart.
task automatic pop_stray_records(ref int port_records[10], ref int popped, ref int foreign);
  logic [31:0] status;
  logic [31:0] head;
  bit          slverr;
  apb_polling = 1;
  for (int record_index = 0; record_index < 64; record_index++) begin
    apb_read(REG_LOG_STATUS, status, slverr);
    if (!status[0]) break;
    apb_read(REG_LOG_HEAD0, head, slverr);
    if (head[3:0] != 4'(EV_PROTOCOL) || head[11:8] >= 10) begin
      $display("NOTE: cycle %0d: record of type %0d for port %0d, tag %0d", cycle, head[3:0],
               head[11:8], head[31:24]);
      foreign++;
    end else begin
      port_records[head[11:8]]++;
      popped++;
    end
    apb_write(REG_LOG_POP, 32'h0);
  end
  apb_polling = 0;
endtask
