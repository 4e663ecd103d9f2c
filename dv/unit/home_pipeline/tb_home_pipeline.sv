// Request pipeline testbench: ingress and tracker models, checked against a golden snoop filter.
module tb_home_pipeline
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  // configuration parameters of the home that the pipeline does not take
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned NUM_SLICES        = 8
);

  localparam int unsigned N            = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int unsigned EVICT_BASE   = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned SET_BITS     = $clog2(SF_SETS);
  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - SET_BITS;
  localparam int unsigned STORED_W     = STORED_TAG_W + MAX_CPU_PORTS + 2 + CHECK_W;

  // A decision is taken from ways merged a few cycles before the load, so a way that changed
  // within this many cycles of progress (cycles with room for snoops) may be seen as it was.
  localparam longint CHANGE_WINDOW = 6;

  localparam int LONG_DELAY = 200;  // longest delay of a transaction that runs long

  typedef enum int {
    TK_FREE,
    TK_TAKEN,      // taken by the pipeline, allocation not yet seen
    TK_ALLOCATED,  // in the hazard CAM, not yet loaded
    TK_WAIT_EVICT, // loaded with a victim, waiting for the invalidation
    TK_RUNNING,    // loaded, write and free scheduled
    TK_WRITING,    // write queued
    TK_ENDING      // write done or none, free scheduled
  } tk_state_e;

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b1;
  mkc_hn_request_t         in_pl_request_q;
  logic                    pl_in_ready_q;
  logic                    pl_in_init_done_q;
  mkc_hn_alloc_t           pl_tk_alloc;
  mkc_hn_load_t            pl_tk_load;
  mkc_hn_sf_write_t        tk_pl_sf_write_q;
  logic                    pl_tk_sf_write_ready_q;
  logic [N-1:0]            tk_all_free;
  mkc_line_addr_t          pl_all_line_q [N];
  mkc_hn_snoop_request_t   pl_sn_snoop;
  logic                    sn_pl_ready_q;
  mkc_hn_err_event_t       pl_rg_err [PL_ERR_PORTS];

  always #5 clk = ~clk;

  // The reset falls after time zero, so the asynchronous resets act before the first clock edge
  // instead of leaving the random initial state in place for it.
  initial #1 rst_n = 1'b0;

  mkc_hn_pipeline #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS)
  ) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .in_pl_request_q        (in_pl_request_q),
    .pl_in_ready_q          (pl_in_ready_q),
    .pl_in_init_done_q      (pl_in_init_done_q),
    .in_all_link_down       (1'b0),
    .pl_tk_alloc            (pl_tk_alloc),
    .pl_tk_load             (pl_tk_load),
    .tk_pl_sf_write_q       (tk_pl_sf_write_q),
    .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
    .tk_all_free            (tk_all_free),
    .pl_all_line_q          (pl_all_line_q),
    .pl_sn_snoop            (pl_sn_snoop),
    .sn_pl_ready_q          (sn_pl_ready_q),
    .pl_rg_err              (pl_rg_err)
  );

  // KNOBS
  string       test;
  int unsigned seed;
  int          requests;         // requests to issue
  int          p_request;        // percent of cycles with a new request offered
  int          p_stall;          // per mille of cycles that start a snoop queue stall
  int          p_abandon;        // per mille of cycles that free a waiting bridge request
  int          p_long;           // percent of transactions that run long
  int          lat_max;          // tracker write and free delay
  int          set_pool;         // sets in use, 0 for random sets over the whole filter
  int          set_step;         // distance between the sets in use
  int          p_repeat;         // percent of requests on the line of the one before
  int          p_fail;           // percent of allocating requests that end without the line
  int          tag_pool;         // tags per set in use
  int          drain_limit;
  int          watchdog;         // cycles with work open and nothing taken or freed
  int          warmup;           // throughput cycles before the measurement
  int          measure;          // throughput cycles measured

  // STATUS
  longint      cycle = 0;
  int          errors = 0;
  int          issued = 0;
  int          loads = 0;
  int          hits = 0;
  int          victims = 0;
  int          allocations = 0;
  int          higher_ways = 0;    // allocations above a just-freed lower way
  int          late_victims = 0;   // victims past a just-changed older candidate
  int          give_ups_way = 0;   // no free way and no victim
  int          give_ups_evict = 0; // a victim but no eviction tracker
  int          back_to_back = 0;   // a request on the line of the one taken the cycle before
  int          forwards = 0;       // lookups merged with a queued write
  int          full_holds = 0;     // cycles a lookup waited for a full bank queue
  longint      progress = 0;
  longint      moved_at = 0;       // last cycle a request was taken or a tracker freed
  longint      longest_quiet = 0;
  mkc_line_addr_t last_line;
  longint      last_taken_at = -10;
  int          overtakes = 0;      // requests passed by a later one on their line
  int          waits = 0;
  int          snoops = 0;
  int          stall_cycles = 0;
  int          sec_events = 0;
  int          ded_events = 0;
  longint      alloc_seq = 0;
  int          taken_count = 0;
  int          next_hold_for = -1;
  int          script_hold_for = -1;
  int          stall_left = 0;
  int          generator_enable = 0;

  // DIRECTED RACES
  // Scripted requests and the update writes can be held until a given cycle, and the snoop
  // queues can be made full for a span of cycles, to line a race up with a stage.
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  longint      write_release_at = 0;
  longint      stall_from = 0;
  longint      stall_until = 0;
  logic        write_taken_now;
  logic        taken_now;
  int          race_flat = -1;       // tracker of the request on race_mine
  mkc_line_addr_t race_mine = '1;    // line of the request that must not take the way
  mkc_line_addr_t race_line = '1;    // line whose write or lookup makes the race
  int          races = 0;            // times the race reached its stage
  int          race_write_stage;     // stage of the request on race_mine when race_line is written
  logic [SF_BANKS-1:0] bank_head_waits;
  int          bank_level [SF_BANKS];
  int          peak_level = 0;       // deepest bank queue since the last clear

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // TRACKER MODEL STATE
  tk_state_e        tk_state [N];
  mkc_hn_op_e       tk_op [N];
  mkc_hn_port_t     tk_port [N];
  mkc_tag_t         tk_tag [N];
  mkc_line_addr_t   tk_line [N];
  longint           tk_seq [N];
  longint           tk_time [N];      // next action
  longint           tk_taken_at [N];
  logic             tk_write_pending [N];
  mkc_hn_sf_write_t tk_write [N];
  int               tk_evict [N];     // eviction tracker a requester waits on
  int               tk_hold_for [N];  // stays until this tracker is loaded (design review H1)
  logic             tk_loaded_once [N];
  logic             tk_gave_up [N];     // passed by a later request on its line
  logic             tk_saw_miss [N];    // its line missed at some time since it arrived
  int               tk_reserved_set [N];
  int               tk_reserved_way [N];
  int               tk_load_way [N];     // way and victim of the last load
  logic             tk_load_victim [N];
  mkc_hn_sf_write_t write_fifo [$];
  int               home_pool [$];
  int               io_write_pool [$];

  // GOLDEN FILTER
  logic             g_valid [SF_SETS][SF_WAYS];
  logic [STORED_TAG_W-1:0] g_tag [SF_SETS][SF_WAYS];
  mkc_hn_presence_t g_presence [SF_SETS][SF_WAYS];
  logic             g_exclusive [SF_SETS][SF_WAYS];
  int               g_reserved [SF_SETS][SF_WAYS];    // tracker that will write the way, or -1
  longint           g_touch [SF_SETS][SF_WAYS];       // progress of its last change
  int               g_pointer [SF_SETS];              // victim search start
  logic             g_bad [SF_SETS][SF_WAYS];         // uncorrectable in the RAM
  int               expect_sec [$];                   // set * SF_WAYS + way of injected errors
  int               expect_ded [$];

  function automatic int set_of(mkc_line_addr_t line_addr);
    return int'(line_addr[SET_BITS-1:0]);
  endfunction

  function automatic logic [STORED_TAG_W-1:0] tag_of(mkc_line_addr_t line_addr);
    return line_addr[LINE_ADDR_W-1:SET_BITS];
  endfunction

  function automatic int golden_way(mkc_line_addr_t line_addr);
    int set = set_of(line_addr);
    for (int w = 0; w < SF_WAYS; w++) begin
      if (g_valid[set][w] && g_tag[set][w] == tag_of(line_addr)) return w;
    end
    return -1;
  endfunction

  function automatic logic is_allocating(mkc_hn_op_e op);
    return op == HN_OP_READ_SHARED || op == HN_OP_READ_UNIQUE || op == HN_OP_CLEAN_UNIQUE;
  endfunction

  function automatic logic is_cpu_op(mkc_hn_op_e op);
    return op <= HN_OP_EVICT;
  endfunction

  function automatic mkc_hn_presence_t bit_of(mkc_hn_port_t port);
    mkc_hn_presence_t presence = '0;
    if (port < mkc_hn_port_t'(NUM_CPU_PORTS)) presence[port[2:0]] = 1'b1;
    return presence;
  endfunction

  function automatic mkc_hn_tracker_t id_of(int flat);
    mkc_hn_tracker_t id;
    if (flat < int'(HOME_TRACKERS)) begin
      id = '{kind: HN_KIND_HOME, index: mkc_hn_index_t'(flat)};
    end else if (flat < int'(EVICT_BASE)) begin
      id = '{kind: HN_KIND_IO_WRITE, index: mkc_hn_index_t'(flat - int'(HOME_TRACKERS))};
    end else begin
      id = '{kind: HN_KIND_EVICT, index: mkc_hn_index_t'(flat - int'(EVICT_BASE))};
    end
    return id;
  endfunction

  function automatic int flat_of(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index);
      HN_KIND_IO_WRITE: return int'(HOME_TRACKERS) + int'(id.index);
      default:          return int'(EVICT_BASE) + int'(id.index);
    endcase
  endfunction

  // A transaction exists on a line from its allocation in the CAM until it frees.
  function automatic logic line_busy(mkc_line_addr_t line_addr, int except);
    for (int t = 0; t < int'(N); t++) begin
      if (t != except && tk_state[t] != TK_FREE && tk_state[t] != TK_TAKEN
          && tk_line[t] == line_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic line_loaded(mkc_line_addr_t line_addr, int except);
    for (int t = 0; t < int'(N); t++) begin
      if (t != except && tk_state[t] >= TK_WAIT_EVICT && tk_line[t] == line_addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int occupancy(int set);
    int count = 0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (g_valid[set][w] || g_reserved[set][w] >= 0) count++;
    end
    for (int t = 0; t < int'(N); t++) begin
      if ((tk_state[t] == TK_TAKEN || tk_state[t] == TK_ALLOCATED) && is_allocating(tk_op[t])
          && set_of(tk_line[t]) == set) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic logic way_free(int set, int way);
    return !g_valid[set][way] && g_reserved[set][way] < 0;
  endfunction

  // A request taken into the hazard stage in the decide cycle is counted (design review H1).
  function automatic logic line_entering(mkc_line_addr_t line_addr);
    return taken_now && in_pl_request_q.line_addr == line_addr;
  endfunction

  // A valid way with no hold whose line has no transaction, entries written in the same cycle
  // counted. A request held in the hazard stage before its check counts, because the compare
  // stage sees its line in flight.
  function automatic logic way_candidate(int set, int way);
    mkc_line_addr_t line_addr = {g_tag[set][way], SET_BITS'(set)};
    if (!g_valid[set][way] || g_reserved[set][way] >= 0) return 1'b0;
    if (line_entering(line_addr)) return 1'b0;
    for (int t = 0; t < int'(N); t++) begin
      if (tk_state[t] != TK_FREE && tk_line[t] == line_addr) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic stable(int set, int way);
    return progress - g_touch[set][way] > CHANGE_WINDOW;
  endfunction

  task automatic touch(mkc_line_addr_t line_addr);
    int way = golden_way(line_addr);
    if (way >= 0) g_touch[set_of(line_addr)][way] = progress;
  endtask

  // EXPECTED SNOOP
  // From the flow tables: the requester is never snooped, SnpShared and SnpOnce go to a unique
  // owner, SnpUnique to every other holder, and a victim's holders get SnpUnique from the
  // eviction tracker.
  function automatic mkc_hn_snoop_request_t expected_snoop(int flat, mkc_hn_load_t load,
                                                           mkc_line_addr_t victim_line);
    mkc_hn_snoop_request_t snoop = '0;
    int set = set_of(tk_line[flat]);
    int way;
    mkc_hn_presence_t others;
    logic exclusive;
    if (load.victim) begin
      way = int'(load.way);
      if (g_presence[set][way] != '0) begin
        snoop = '{
            valid: 1'b1,
            kind: CHI_SNP_UNIQUE,
            id: '{kind: HN_KIND_EVICT, index: load.evict_index},
            targets: g_presence[set][way],
            exclusive: g_exclusive[set][way],
            line_addr: victim_line
        };
      end
      return snoop;
    end
    way = golden_way(tk_line[flat]);
    if (way < 0) return snoop;
    others    = g_presence[set][way] & ~bit_of(tk_port[flat]);
    exclusive = g_exclusive[set][way];
    if (others == '0) return snoop;
    snoop.id        = id_of(flat);
    snoop.targets   = others;
    snoop.line_addr = tk_line[flat];
    case (tk_op[flat])
      HN_OP_READ_SHARED: begin
        snoop.valid     = exclusive;
        snoop.kind      = CHI_SNP_SHARED;
        snoop.exclusive = 1'b1;
      end
      HN_OP_RD_SNAPSHOT: begin
        snoop.valid     = exclusive;
        snoop.kind      = CHI_SNP_ONCE;
        snoop.exclusive = 1'b1;
      end
      HN_OP_READ_UNIQUE, HN_OP_CLEAN_UNIQUE, HN_OP_WR_FULL, HN_OP_WR_PARTIAL: begin
        snoop.valid     = 1'b1;
        snoop.kind      = CHI_SNP_UNIQUE;
        snoop.exclusive = exclusive;
      end
      default: snoop.valid = 1'b0;
    endcase
    if (!snoop.valid) snoop = '0;
    return snoop;
  endfunction

  // UPDATE OF A TRANSACTION
  // The new entry as the flow fixes it, with the snoop answers drawn at random.
  function automatic void plan_write(int flat, logic hit, int way);
    mkc_hn_sf_write_t write;
    int               set = set_of(tk_line[flat]);
    mkc_hn_presence_t requester = bit_of(tk_port[flat]);
    mkc_hn_presence_t presence;
    write = '{
        valid: 1'b1,
        id: id_of(flat),
        line_addr: tk_line[flat],
        way: mkc_hn_way_t'(way),
        entry_valid: 1'b1,
        exclusive: 1'b0,
        presence: '0
    };
    tk_write_pending[flat] = 1'b0;
    if (!hit) begin
      if (!is_allocating(tk_op[flat])) return;
      write.presence  = (requester != '0) ? requester : 1;
      write.exclusive = (tk_op[flat] != HN_OP_READ_SHARED) || ($urandom_range(1) == 1);
      // a request that failed leaves the requester unlisted
      write.entry_valid = ($urandom_range(99) >= p_fail);
      tk_write_pending[flat] = 1'b1;
    end else begin
      presence = g_presence[set][way];
      case (tk_op[flat])
        HN_OP_READ_SHARED: begin
          if (g_exclusive[set][way] && $urandom_range(1) == 0) presence &= requester;
          write.presence  = presence | requester;
          write.exclusive = 1'b0;
          tk_write_pending[flat] = 1'b1;
        end
        HN_OP_READ_UNIQUE, HN_OP_CLEAN_UNIQUE: begin
          write.presence  = (requester != '0) ? requester : presence;
          write.exclusive = 1'b1;
          tk_write_pending[flat] = 1'b1;
        end
        HN_OP_WRITE_BACK, HN_OP_EVICT: begin
          write.presence    = presence & ~requester;
          write.entry_valid = (write.presence != '0);
          write.exclusive   = 1'b0;
          tk_write_pending[flat] = (presence & requester) != '0;
        end
        HN_OP_WR_FULL, HN_OP_WR_PARTIAL: begin
          write.entry_valid = 1'b0;
          tk_write_pending[flat] = 1'b1;
        end
        default: tk_write_pending[flat] = 1'b0;
      endcase
    end
    if (!write.entry_valid) begin
      write.presence  = '0;
      write.exclusive = 1'b0;
    end
    tk_write[flat] = write;
  endfunction

  function automatic longint delay();
    if ($urandom_range(99) < p_long) return longint'($urandom_range(40, LONG_DELAY));
    return longint'($urandom_range(0, lat_max));
  endfunction

  // LOAD CHECKS
  task automatic check_load(mkc_hn_load_t load);
    int               flat = flat_of(load.id);
    int               set;
    int               way;
    int               evict;
    logic             allocate;
    mkc_line_addr_t   victim_line;
    mkc_hn_snoop_request_t snoop;
    if (flat >= int'(EVICT_BASE) || tk_state[flat] != TK_ALLOCATED) begin
      fail($sformatf("load for tracker %0d that is not waiting for one", flat));
      return;
    end
    loads++;
    set = set_of(tk_line[flat]);
    way = golden_way(tk_line[flat]);
    allocate = is_allocating(tk_op[flat]) && way < 0;

    // one transaction per line, served in the order of the hazard stage
    if (line_loaded(tk_line[flat], flat)) begin
      fail($sformatf("tracker %0d loaded on line %h while another transaction holds it", flat,
                     tk_line[flat]));
    end
    for (int t = 0; t < int'(N); t++) begin
      if (t != flat && tk_state[t] == TK_ALLOCATED && tk_line[t] == tk_line[flat]
          && tk_seq[t] < tk_seq[flat]) begin
        // Only a request that needed a new entry can give its turn away, so its line must
        // have been a miss at some time since it arrived.
        if (!is_allocating(tk_op[t]) || !tk_saw_miss[t]) begin
          fail($sformatf("tracker %0d (%s) passed tracker %0d (%s) on line %h, which never missed",
                         flat, tk_op[flat].name(), t, tk_op[t].name(), tk_line[flat]));
        end else if (!tk_gave_up[t]) begin
          overtakes++;
        end
        tk_gave_up[t] = 1'b1;
      end
    end

    // hit and entry
    if (load.hit != (way >= 0)) begin
      fail($sformatf("tracker %0d line %h hit %0d, golden filter says %0d", flat, tk_line[flat],
                     load.hit, way >= 0));
    end else if (load.hit) begin
      hits++;
      if (int'(load.way) != way || !load.entry.valid
          || load.entry.presence != g_presence[set][way]
          || load.entry.exclusive != g_exclusive[set][way]
          || load.entry.tag != SF_TAG_W'(g_tag[set][way])) begin
        fail($sformatf("tracker %0d hit way %0d entry %p, golden way %0d presence %b unique %b",
                       flat, load.way, load.entry, way, g_presence[set][way],
                       g_exclusive[set][way]));
      end
      if (load.victim) fail($sformatf("tracker %0d hit and took a victim", flat));
    end

    // allocation and victims
    victim_line = '0;
    if ((allocate || load.hit) && int'(load.way) >= SF_WAYS) begin
      fail($sformatf("tracker %0d loaded with way %0d", flat, load.way));
      return;
    end
    if (!allocate && load.victim) fail($sformatf("tracker %0d took a victim it needs none", flat));
    if (allocate && !load.victim) begin
      allocations++;
      if (g_valid[set][load.way] || g_reserved[set][load.way] >= 0) begin
        fail($sformatf("tracker %0d allocated way %0d of set %0d, which is %s", flat, load.way,
                       set, g_valid[set][load.way] ? "valid" : "held"));
      end
      // the lowest invalid way that no tracker holds
      for (int w = 0; w < int'(load.way); w++) begin
        if (way_free(set, w)) begin
          if (stable(set, w)) begin
            fail($sformatf("tracker %0d allocated way %0d of set %0d above free way %0d", flat,
                           load.way, set, w));
          end else begin
            higher_ways++;
          end
          break;
        end
      end
      reserve(flat, set, int'(load.way));
    end
    if (allocate && load.victim) begin
      victims++;
      evict = int'(EVICT_BASE) + int'(load.evict_index);
      for (int w = 0; w < SF_WAYS; w++) begin
        if (way_free(set, w) && stable(set, w)) begin
          fail($sformatf("tracker %0d evicted in set %0d with way %0d free", flat, set, w));
        end
      end
      if (!g_valid[set][load.way] || g_reserved[set][load.way] >= 0) begin
        fail($sformatf("tracker %0d victim way %0d of set %0d is not a valid unheld way", flat,
                       load.way, set));
      end
      victim_line = {g_tag[set][load.way], SET_BITS'(set)};
      if (line_busy(victim_line, -1) || line_entering(victim_line)) begin
        fail($sformatf("tracker %0d victim line %h has a transaction", flat, victim_line));
      end

      // the first candidate from the set's pointer, which moves past every victim
      for (int step = 0; step < SF_WAYS; step++) begin
        int w = (g_pointer[set] + step) % SF_WAYS;
        if (w == int'(load.way)) break;
        if (way_candidate(set, w)) begin
          if (stable(set, w)) begin
            fail($sformatf("tracker %0d evicted way %0d of set %0d past way %0d (pointer %0d)",
                           flat, load.way, set, w, g_pointer[set]));
          end else begin
            late_victims++;
          end
          break;
        end
      end
      g_pointer[set] = (int'(load.way) + 1) % SF_WAYS;
      if (load.victim_entry.presence != g_presence[set][load.way]
          || load.victim_entry.exclusive != g_exclusive[set][load.way]
          || load.victim_entry.tag != SF_TAG_W'(g_tag[set][load.way])) begin
        fail($sformatf("tracker %0d victim entry %p differs from the golden filter", flat,
                       load.victim_entry));
      end
      if (tk_state[evict] != TK_FREE) begin
        fail($sformatf("eviction tracker %0d taken while busy", evict));
      end
      tk_state[evict] = TK_RUNNING;
      tk_line[evict]  = victim_line;
      tk_time[evict]  = cycle + delay();
      tk_write[evict] = '{
          valid: 1'b1,
          id: id_of(evict),
          line_addr: victim_line,
          way: load.way,
          entry_valid: 1'b0,
          exclusive: 1'b0,
          presence: '0
      };
      tk_write_pending[evict] = 1'b1;
      reserve(flat, set, int'(load.way));
    end

    // snoops
    snoop = expected_snoop(flat, load, victim_line);
    if (pl_sn_snoop != snoop) begin
      fail($sformatf("tracker %0d snoop %p, expected %p", flat, pl_sn_snoop, snoop));
    end
    if (pl_sn_snoop.valid) snoops++;

    // tracker plan
    tk_load_way[flat]    = int'(load.way);
    tk_load_victim[flat] = load.victim;
    plan_write(flat, load.hit, int'(load.way));
    tk_loaded_once[flat] = 1'b1;
    if (load.victim) begin
      tk_state[flat] = TK_WAIT_EVICT;
      tk_evict[flat] = evict;
    end else begin
      tk_state[flat] = TK_RUNNING;
      tk_time[flat]  = cycle + delay();
    end
  endtask

  // WRITE AND FREE
  task automatic apply_write(mkc_hn_sf_write_t write);
    int flat = flat_of(write.id);
    int set = set_of(write.line_addr);
    int way = int'(write.way);
    g_valid[set][way]     = write.entry_valid;
    g_tag[set][way]       = tag_of(write.line_addr);
    g_presence[set][way]  = write.presence;
    g_exclusive[set][way] = write.exclusive;
    g_bad[set][way]       = 1'b0;
    if (g_reserved[set][way] == flat) begin
      g_reserved[set][way]  = -1;
      tk_reserved_set[flat] = -1;
    end
    g_touch[set][way] = progress;
    if (!write.entry_valid) begin
      for (int t = 0; t < int'(N); t++) begin
        if (tk_state[t] == TK_ALLOCATED && tk_line[t] == write.line_addr) tk_saw_miss[t] = 1'b1;
      end
    end
    tk_state[flat] = TK_ENDING;
    tk_time[flat]  = cycle + longint'($urandom_range(0, lat_max));
    // the requester of a victim goes on once the way is invalid
    for (int t = 0; t < int'(N); t++) begin
      if (tk_state[t] == TK_WAIT_EVICT && tk_evict[t] == flat) begin
        tk_state[t] = TK_RUNNING;
        tk_time[t]  = cycle + delay();
      end
    end
  endtask

  task automatic reserve(int flat, int set, int way);
    g_reserved[set][way]  = flat;
    tk_reserved_set[flat] = set;
    tk_reserved_way[flat] = way;
  endtask

  task automatic apply_free(int flat);
    int set = tk_reserved_set[flat];
    int way = tk_reserved_way[flat];
    if (set >= 0 && g_reserved[set][way] == flat) begin
      g_reserved[set][way] = -1;
      g_touch[set][way]    = progress;
    end
    touch(tk_line[flat]);
    tk_reserved_set[flat] = -1;
    tk_state[flat] = TK_FREE;
    if (flat < int'(HOME_TRACKERS)) begin
      home_pool.push_back(flat);
    end else if (flat < int'(EVICT_BASE)) begin
      io_write_pool.push_back(flat);
    end
  endtask

  // MONITOR
  // Loads and give-ups are checked before the cycle's writes and frees, because the decide stage
  // saw the state before them. Allocations come last, because the hazard stage counts this
  // cycle's frees and eviction, and a request can be allocated in the cycle it is taken.
  int             taken_flat;
  mkc_line_addr_t trace_line;

  initial if (!$value$plusargs("trace_line=%h", trace_line)) trace_line = '1;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (sn_pl_ready_q) progress++;
      taken_now = in_pl_request_q.valid && pl_in_ready_q;
      write_taken_now = tk_pl_sf_write_q.valid && pl_tk_sf_write_ready_q;
`ifdef HPIPE_TRACE
      trace_cycle();
`endif

      if (pl_tk_load.valid) begin
        check_load(pl_tk_load);
      end else if (pl_sn_snoop.valid) begin
        fail("snoop request without a load");
      end
      if (u_dut.d_fire && u_dut.d_give_up) check_give_up(int'(u_dut.d_q.stage.flat));
      if (pl_tk_load.valid === 1'b0 && !sn_pl_ready_q) stall_cycles++;
      count_internal();

      for (int k = 0; k < int'(PL_ERR_PORTS); k++) begin
        if (pl_rg_err[k].valid) check_error(k, pl_rg_err[k]);
      end

      if (tk_pl_sf_write_q.valid && pl_tk_sf_write_ready_q) begin
        if (write_fifo.size() == 0) begin
          fail("update taken with none offered");
        end else begin
          void'(write_fifo.pop_front());
          apply_write(tk_pl_sf_write_q);
        end
      end

      for (int t = 0; t < int'(N); t++) begin
        if (tk_all_free[t]) apply_free(t);
      end

      if (taken_now) begin
        taken_flat = flat_of(in_pl_request_q.id);
        if (in_pl_request_q.line_addr == last_line && cycle == last_taken_at + 1) back_to_back++;
        last_line     = in_pl_request_q.line_addr;
        last_taken_at = cycle;
        tk_state[taken_flat]       = TK_TAKEN;
        tk_op[taken_flat]          = in_pl_request_q.op;
        tk_port[taken_flat]        = in_pl_request_q.port;
        tk_tag[taken_flat]         = in_pl_request_q.tag;
        tk_line[taken_flat]        = in_pl_request_q.line_addr;
        tk_taken_at[taken_flat]    = cycle;
        tk_hold_for[taken_flat]    = next_hold_for;
        tk_loaded_once[taken_flat] = 1'b0;
        tk_gave_up[taken_flat]     = 1'b0;
        tk_load_way[taken_flat]    = -1;
        if (in_pl_request_q.line_addr == race_mine) race_flat = taken_flat;
        issued++;
        taken_count++;
      end

      if (pl_tk_alloc.valid) check_alloc(pl_tk_alloc);

      for (int t = 0; t < int'(N); t++) begin
        if (tk_state[t] == TK_TAKEN && cycle - tk_taken_at[t] > 64) begin
          fail($sformatf("tracker %0d taken %0d cycles ago and never allocated", t,
                         cycle - tk_taken_at[t]));
          tk_state[t] = TK_FREE;
        end
      end

      check_watchdog();
    end
  end

  // WATCHDOG
  // Work is open while the filter clears, a request is due or offered, an update is queued or
  // a tracker is busy. Every transaction ends in a free and the number of requests is fixed,
  // so a run that takes and frees nothing for the bound is stuck and is ended here.
  function automatic logic work_open();
    if (!pl_in_init_done_q || issued < requests || in_pl_request_q.valid) return 1'b1;
    if (write_fifo.size() != 0) return 1'b1;
    for (int t = 0; t < int'(N); t++) begin
      if (tk_state[t] != TK_FREE) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic dump_open();
    for (int t = 0; t < int'(N); t++) begin
      if (tk_state[t] != TK_FREE && errors < 40) begin
        $display("  tracker %0d state %s line %h op %s", t, tk_state[t].name(), tk_line[t],
                 tk_op[t].name());
      end
    end
  endtask

  task automatic check_watchdog();
    if (taken_now || tk_all_free != '0 || !work_open()) moved_at = cycle;
    if (cycle - moved_at > longest_quiet) longest_quiet = cycle - moved_at;
    if (cycle - moved_at > longint'(watchdog)) begin
      fail($sformatf("watchdog: no request taken and no tracker freed for %0d cycles", watchdog));
      dump_open();
      $display("TEST FAILED with %0d errors, the pipeline is stuck", errors);
      $fatal(1, "pipeline watchdog");
    end
  endtask

  // A request may give up only when its set has no free way and either no victim or no free
  // eviction tracker (design review H1).
  task automatic check_give_up(int flat);
    int   set = set_of(tk_line[flat]);
    logic evict_free = 1'b0;
    logic candidate = 1'b0;
    for (int e = int'(EVICT_BASE); e < int'(N); e++) begin
      if (tk_state[e] == TK_FREE) evict_free = 1'b1;
    end
    for (int w = 0; w < SF_WAYS; w++) begin
      if (way_free(set, w) && stable(set, w)) begin
        fail($sformatf("tracker %0d gave up its line with way %0d of set %0d free", flat, w, set));
      end
      if (way_candidate(set, w)) candidate = 1'b1;
      if (way_candidate(set, w) && stable(set, w) && evict_free) begin
        fail($sformatf("tracker %0d gave up its line with victim way %0d of set %0d and an eviction tracker free",
                       flat, w, set));
      end
    end
    if (candidate && !evict_free) give_ups_evict++;
    else give_ups_way++;
  endtask

  // A bank head that could be written but waits for a lookup of its set in read or correct.
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_head_wait
    assign bank_head_waits[b] = u_dut.g_bank[b].u_bank.head_valid
                              && !u_dut.g_bank[b].u_bank.init_valid
                              && !u_dut.g_bank[b].u_bank.lookup_valid
                              && u_dut.g_bank[b].u_bank.head_blocked;
    assign bank_level[b] = int'(u_dut.g_bank[b].u_bank.level_q);
  end

  // Forwarding and full queues are seen inside the pipeline, for the counts only.
  task automatic count_internal();
    count_race();
    for (int b = 0; b < SF_BANKS; b++) begin
      if (bank_level[b] > peak_level) peak_level = bank_level[b];
    end
    if (u_dut.c_q.item.valid && !u_dut.stall && |u_dut.bank_forward_hit[u_dut.c_bank]) begin
      forwards++;
    end
    if (u_dut.h_cur.valid && !u_dut.init_active_q && !u_dut.stall
        && u_dut.bank_full_q[u_dut.h_bank]) begin
      full_holds++;
    end
  endtask

  // Each race is counted in the cycle it reaches the stage it needs.
  task automatic count_race();
    mkc_line_addr_t race_write_line = tk_pl_sf_write_q.line_addr;
    logic           in_read = u_dut.r_q.item.valid && u_dut.r_q.item.line_addr == race_mine;
    logic           in_correct = u_dut.c_q.item.valid && u_dut.c_q.item.line_addr == race_mine;
    case (test)
      "race_drain": begin
        if ((in_read || in_correct) && bank_head_waits[set_of(race_mine) % SF_BANKS]) begin
          races++;
        end
      end
      "race_dirty": begin
        if (write_taken_now && race_write_line == race_line && !tk_pl_sf_write_q.entry_valid) begin
          if (in_read) race_write_stage = 1;
          else if (in_correct) race_write_stage = 2;
          else if (u_dut.m_q.item.valid && u_dut.m_q.item.line_addr == race_mine) begin
            race_write_stage = 3;
          end
          if (in_correct && !u_dut.stall) races++;
        end
      end
      "race_flight": begin
        if (u_dut.m_q.item.valid && u_dut.m_q.item.line_addr == race_mine) begin
          for (int i = 0; i < 3; i++) begin
            if (u_dut.flight_valid[i] && u_dut.flight_line[i] == race_line) races++;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

`ifdef HPIPE_TRACE
  task automatic trace_cycle();
    int flat;
    if (pl_tk_load.valid) begin
      flat = flat_of(pl_tk_load.id);
      if (set_of(tk_line[flat]) == set_of(trace_line)) begin
        $display("%0d load t%0d line %h hit %0d way %0d victim %0d", cycle, flat, tk_line[flat],
                 pl_tk_load.hit, pl_tk_load.way, pl_tk_load.victim);
      end
    end
    if (tk_pl_sf_write_q.valid && pl_tk_sf_write_ready_q
        && set_of(tk_pl_sf_write_q.line_addr) == set_of(trace_line)) begin
      $display("%0d write t%0d line %h way %0d valid %0d", cycle, flat_of(tk_pl_sf_write_q.id),
               tk_pl_sf_write_q.line_addr, tk_pl_sf_write_q.way, tk_pl_sf_write_q.entry_valid);
    end
    for (int t = 0; t < int'(N); t++) begin
      if (tk_all_free[t] && set_of(tk_line[t]) == set_of(trace_line)) begin
        $display("%0d free t%0d line %h", cycle, t, tk_line[t]);
      end
    end
    if (u_dut.d_fire && set_of(u_dut.d_q.stage.item.line_addr) == set_of(trace_line)) begin
      $display("%0d decide t%0d hit %0d give_up %0d free %0d victim %0d", cycle,
               u_dut.d_q.stage.flat, u_dut.d_q.match.hit, u_dut.d_give_up,
               u_dut.d_q.match.free_found, u_dut.d_q.match.victim_found);
    end
    if (u_dut.m_q.item.valid && set_of(u_dut.m_q.item.line_addr) == set_of(trace_line)) begin
      $display("%0d compare t%0d hold %b record %b dirty %b", cycle, u_dut.m_q.flat,
               u_dut.m_hold_mask, u_dut.m_record_mask, u_dut.m_dirty_q);
      $display("    pointer %0d model %0d candidate %b in_flight %b valid %b decide %b",
               u_dut.m_pointer_q, g_pointer[set_of(trace_line)], u_dut.u_compare.candidate,
               u_dut.u_compare.in_flight, u_dut.u_compare.valid, u_dut.decide_ways);
      for (int e = 0; e < int'(N); e++) begin
        if (u_dut.u_cam.set_match_q[e]) begin
          $display("    entry %0d line %h %p", e, pl_all_line_q[e], u_dut.u_cam.entry_q[e]);
        end
      end
    end
  endtask
`endif

  task automatic check_alloc(mkc_hn_alloc_t alloc);
    int   flat = flat_of(alloc.id);
    logic busy;
    if (flat >= int'(EVICT_BASE) || tk_state[flat] != TK_TAKEN) begin
      fail($sformatf("allocation of tracker %0d that was not taken", flat));
      return;
    end
    if (alloc.op != tk_op[flat] || alloc.port != tk_port[flat] || alloc.tag != tk_tag[flat]) begin
      fail($sformatf("allocation of tracker %0d with the wrong request fields", flat));
    end
    busy = line_busy(tk_line[flat], flat);
    if (alloc.waiting != busy) begin
      fail($sformatf("tracker %0d line %h waiting %0d, but the line %s a transaction", flat,
                     tk_line[flat], alloc.waiting, busy ? "has" : "has no"));
    end
    if (alloc.waiting) waits++;
    tk_state[flat]    = TK_ALLOCATED;
    tk_seq[flat]      = alloc_seq++;
    tk_saw_miss[flat] = golden_way(tk_line[flat]) < 0;
  endtask

  task automatic check_error(int k, mkc_hn_err_event_t event_record);
    int key = int'(event_record.set) * SF_WAYS + int'(event_record.way);
    int found = -1;
    if (k == 0) begin
      sec_events++;
      foreach (expect_sec[i]) if (expect_sec[i] == key) found = i;
      if (found < 0 || event_record.kind != EVT_SF_SEC) begin
        fail($sformatf("unexpected corrected-entry event set %0d way %0d", event_record.set,
                       event_record.way));
      end else begin
        expect_sec.delete(found);
      end
    end else begin
      ded_events++;
      foreach (expect_ded[i]) if (expect_ded[i] == key) found = i;
      if (found < 0 || event_record.kind != ERR_SF_DED) begin
        fail($sformatf("unexpected uncorrectable-entry event set %0d way %0d", event_record.set,
                       event_record.way));
      end
    end
    if (!event_record.set_valid || !event_record.line_valid || !event_record.id_valid) begin
      fail("filter error event without its set, line and tracker");
    end
  endtask

  // DRIVERS
  mkc_hn_request_t scripted [$];
  longint          scripted_at [$];  // cycle from which each scripted request may go

  function automatic mkc_line_addr_t random_line();
    int set;
    logic [STORED_TAG_W-1:0] tag;
    if (set_pool == 0) begin
      set = $urandom_range(SF_SETS - 1);
      tag = STORED_TAG_W'({$urandom, $urandom});
    end else begin
      set = ($urandom_range(set_pool - 1) * set_step) % SF_SETS;
      tag = STORED_TAG_W'($urandom_range(tag_pool - 1) + 1);
    end
    return {tag, SET_BITS'(set)};
  endfunction

  // Throughput traffic is allocating misses into random sets that still have a way to give,
  // so nothing is evicted and every request makes one update write.
  function automatic logic throughput_request(output mkc_hn_request_t request);
    int set = 0;
    request = '0;
    for (int draw = 0; draw < 32; draw++) begin
      set = $urandom_range(SF_SETS - 1);
      if (occupancy(set) < SF_WAYS) break;
    end
    request.op        = HN_OP_READ_SHARED;
    request.port      = mkc_hn_port_t'($urandom_range(NUM_CPU_PORTS - 1));
    request.line_addr = {STORED_TAG_W'({$urandom, $urandom}), SET_BITS'(set)};
    return 1'b1;
  endfunction

  function automatic logic random_request(output mkc_hn_request_t request);
    int pick = $urandom_range(99);
    request = '0;
    request.line_addr = ($urandom_range(99) < p_repeat) ? last_line : random_line();
    if (pick < 20) request.op = HN_OP_READ_SHARED;
    else if (pick < 35) request.op = HN_OP_READ_UNIQUE;
    else if (pick < 42) request.op = HN_OP_CLEAN_UNIQUE;
    else if (pick < 52) request.op = HN_OP_WRITE_BACK;
    else if (pick < 62) request.op = HN_OP_EVICT;
    else if (pick < 72) request.op = HN_OP_RD_SNAPSHOT;
    else if (pick < 77) request.op = HN_OP_RD_NOSNOOP;
    else if (pick < 87) request.op = HN_OP_WR_FULL;
    else if (pick < 95) request.op = HN_OP_WR_PARTIAL;
    else request.op = HN_OP_WR_NOSNOOP;
    request.port = is_cpu_op(request.op) ? mkc_hn_port_t'($urandom_range(NUM_CPU_PORTS - 1))
                                         : IO_PORT;
    return 1'b1;
  endfunction

  function automatic logic take_tracker(inout mkc_hn_request_t request);
    int slot;
    int flat;
    if (request.op >= HN_OP_WR_FULL && request.op <= HN_OP_WR_NOSNOOP) begin
      if (io_write_pool.size() == 0) return 1'b0;
      slot = $urandom_range(io_write_pool.size() - 1);
      flat = io_write_pool[slot];
      io_write_pool.delete(slot);
    end else begin
      if (home_pool.size() == 0) return 1'b0;
      slot = $urandom_range(home_pool.size() - 1);
      flat = home_pool[slot];
      home_pool.delete(slot);
    end
    request.valid = 1'b1;
    request.id    = id_of(flat);
    request.tag   = mkc_tag_t'($urandom);
    return 1'b1;
  endfunction

  logic [N-1:0] free_next;
  logic         abandoned;

  always @(negedge clk) begin
    if (rst_n) begin
      mkc_hn_request_t request;
      logic            have;

      // requests, held until taken
      if (in_pl_request_q.valid && taken_now) in_pl_request_q.valid = 1'b0;
      if (!in_pl_request_q.valid && pl_in_init_done_q && issued < requests) begin
        have = 1'b0;
        next_hold_for = -1;
        if (scripted.size() != 0) begin
          if (scripted[0].valid && cycle >= scripted_at[0]) begin
            request = scripted[0];
            have = 1'b1;
          end
        end else if (generator_enable != 0 && $urandom_range(99) < p_request) begin
          if (test == "throughput") have = throughput_request(request);
          else have = random_request(request);
        end
        if (have && take_tracker(request)) begin
          in_pl_request_q = request;
          if (scripted.size() != 0) begin
            void'(scripted.pop_front());
            void'(scripted_at.pop_front());
          end
          next_hold_for = script_hold_for;
          script_hold_for = -1;
        end
      end

      // transactions
      free_next = '0;
      abandoned = 1'b0;
      for (int t = 0; t < int'(N); t++) begin
        case (tk_state[t])
          TK_RUNNING: begin
            if (cycle >= tk_time[t]) begin
              if (tk_write_pending[t]) begin
                write_fifo.push_back(tk_write[t]);
                tk_state[t] = TK_WRITING;
              end else begin
                tk_state[t] = TK_ENDING;
                tk_time[t]  = cycle + longint'($urandom_range(0, lat_max));
              end
            end
          end
          TK_ENDING: begin
            if (cycle >= tk_time[t] && (tk_hold_for[t] == -1
                                        || (tk_hold_for[t] >= 0 && tk_loaded_once[tk_hold_for[t]])))
                begin
              free_next[t] = 1'b1;
            end
          end
          TK_ALLOCATED: begin
            // a bridge request dropped before it holds its line, at most one per cycle
            if (!abandoned && tk_port[t] == IO_PORT && $urandom_range(999) < p_abandon) begin
              free_next[t] = 1'b1;
              abandoned    = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
      tk_all_free = free_next;
      // an offer not yet taken stays, whatever the hold
      if (write_fifo.size() != 0
          && (cycle >= write_release_at || (tk_pl_sf_write_q.valid && !write_taken_now))) begin
        tk_pl_sf_write_q = write_fifo[0];
      end else begin
        tk_pl_sf_write_q = '0;
      end

      // snoop queue room
      if (stall_left > 0) begin
        stall_left--;
      end else if ($urandom_range(999) < p_stall) begin
        stall_left = $urandom_range(1, 6);
      end
      sn_pl_ready_q = (stall_left == 0) && !(cycle >= stall_from && cycle < stall_until);
    end
  end

  // ERROR INJECTION
  // Bits of a stored entry are flipped in the behavioral RAM while nothing uses the set.
  int                  inject_bank;
  int                  inject_way;
  int                  inject_row;
  logic [STORED_W-1:0] inject_mask;
  logic                inject_now = 1'b0;
  logic [STORED_W-1:0] stored_word [SF_BANKS][SF_WAYS];  // the row named by inject_row

`ifndef MKC_ASAP7_MACROS
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_inject_bank
    for (genvar w = 0; w < SF_WAYS; w++) begin : g_inject_way
      always @(negedge clk) begin
        if (inject_now && inject_bank == b && inject_way == w) begin
          u_dut.g_bank[b].u_bank.g_way[w].u_column.g_behavioral.memory_q[inject_row] ^=
              inject_mask;
        end
        stored_word[b][w] = u_dut.g_bank[b].u_bank.g_way[w].u_column.g_behavioral.memory_q[inject_row];
      end
    end
  end
`endif

  task automatic inject(int set, int way, int bits);
    int first;
    int second;
    inject_bank = set % SF_BANKS;
    inject_row  = set / SF_BANKS;
    inject_way  = way;
    inject_mask = '0;
    first       = $urandom_range(STORED_W - 1);
    inject_mask[first] = 1'b1;
    if (bits == 2) begin
      do second = $urandom_range(STORED_W - 1); while (second == first);
      inject_mask[second] = 1'b1;
    end
    inject_now = 1'b1;
    @(posedge clk);
    inject_now = 1'b0;
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet++;
      for (int t = 0; t < int'(N); t++) if (tk_state[t] != TK_FREE) quiet = 0;
      if (in_pl_request_q.valid || write_fifo.size() != 0) quiet = 0;
    end
  endtask

  task automatic issue(mkc_hn_op_e op, mkc_hn_port_t port, mkc_line_addr_t line_addr,
                       int hold_for);
    mkc_hn_request_t request = '0;
    request.valid     = 1'b1;
    request.op        = op;
    request.port      = port;
    request.line_addr = line_addr;
    requests++;
    script_hold_for = hold_for;
    scripted.push_back(request);
    scripted_at.push_back(0);
    while (scripted.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  function automatic int last_taken(mkc_line_addr_t line_addr);
    int found = -1;
    longint latest = -1;
    for (int t = 0; t < int'(N); t++) begin
      if (tk_state[t] != TK_FREE && tk_line[t] == line_addr && tk_taken_at[t] > latest) begin
        latest = tk_taken_at[t];
        found  = t;
      end
    end
    return found;
  endfunction

  // DIRECTED: ERRORS
  task automatic run_ecc();
    logic [STORED_W-1:0] good_word;
    int set;
    int way;
    int rounds = 0;
    mkc_line_addr_t line_addr;
    generator_enable = 0;
    for (int i = 0; i < 16; i++) begin
      issue(HN_OP_READ_SHARED, mkc_hn_port_t'(i % NUM_CPU_PORTS), random_line(), -1);
    end
    wait_idle();
    for (int round = 0; round < 24; round++) begin
      set = -1;
      for (int s = 0; s < SF_SETS && set < 0; s++) begin
        for (int w = 0; w < SF_WAYS; w++) begin
          if (g_valid[s][w] && !g_bad[s][w] && ($urandom_range(3) == 0 || s == SF_SETS - 1)) begin
            set = s;
            way = w;
            break;
          end
        end
      end
      if (set < 0) break;
      rounds++;
      line_addr = {g_tag[set][way], SET_BITS'(set)};
      if (round % 2 == 0) begin
        inject_bank = set % SF_BANKS;
        inject_row  = set / SF_BANKS;
        @(posedge clk);
        good_word = stored_word[inject_bank][way];
        inject(set, way, 1);
        expect_sec.push_back(set * SF_WAYS + way);
        issue(HN_OP_RD_SNAPSHOT, IO_PORT, line_addr, -1);
        wait_idle();
        @(posedge clk);
        if (stored_word[set % SF_BANKS][way] !== good_word) begin
          fail($sformatf("set %0d way %0d not written back after its correction", set, way));
        end
        // corrected and written back, so a second lookup is clean
        issue(HN_OP_RD_SNAPSHOT, IO_PORT, line_addr, -1);
        wait_idle();
      end else begin
        inject(set, way, 2);
        g_valid[set][way]      = 1'b0;
        g_bad[set][way]        = 1'b1;
        g_touch[set][way]      = progress;
        expect_ded.push_back(set * SF_WAYS + way);
        issue(HN_OP_RD_SNAPSHOT, IO_PORT, line_addr, -1);
        wait_idle();
      end
    end
    if (expect_sec.size() != 0) fail($sformatf("%0d corrected entries never reported",
                                               expect_sec.size()));
    if (ded_events < rounds / 2) fail("uncorrectable entries not reported");
    $display("RESULT home_pipeline_ecc rounds=%0d corrected=%0d uncorrectable=%0d", rounds,
             sec_events, ded_events);
  endtask

  // DIRECTED: VICTIM LINES HELD BY THE BRIDGE
  // Every way of a set holds a line that a write-no-snoop keeps until a write to Y, which waits
  // behind a ReadShared of Y, has had its lookup (design review H1). The ReadShared must give Y
  // to the write instead of waiting on a way, or nothing moves again.
  task automatic run_victim();
    mkc_line_addr_t line_y;
    mkc_line_addr_t held;
    int             holders [$];
    int             write_y;
    int             set;
    generator_enable = 0;
    p_fail           = 0;
    for (int round = 0; round < 8; round++) begin
      set    = (round * 7) % SF_SETS;
      line_y = {STORED_TAG_W'(100 * round + 99), SET_BITS'(set)};
      holders.delete();
      for (int w = 0; w < SF_WAYS; w++) begin
        issue(HN_OP_READ_SHARED, 0, {STORED_TAG_W'(100 * round + w + 1), SET_BITS'(set)}, -1);
      end
      wait_idle();
      for (int w = 0; w < SF_WAYS; w++) begin
        held = {STORED_TAG_W'(100 * round + w + 1), SET_BITS'(set)};
        issue(HN_OP_WR_NOSNOOP, IO_PORT, held, -2);
        holders.push_back(last_taken(held));
      end
      issue(HN_OP_READ_SHARED, 1 % NUM_CPU_PORTS, line_y, -1);
      repeat (20) @(posedge clk);
      issue(HN_OP_WR_FULL, IO_PORT, line_y, -1);
      write_y = last_taken(line_y);
      foreach (holders[i]) begin
        if (holders[i] >= 0 && write_y >= 0) tk_hold_for[holders[i]] = write_y;
      end
      wait_idle();
    end
    $display("RESULT home_pipeline_victim rounds=8 victims=%0d overtakes=%0d", victims, overtakes);
    if (overtakes < 8) fail("the ReadShared never gave its line to the write behind it");
    if (victims < 8) fail("the ReadShared never evicted once the holders ended");
  endtask

  // DIRECTED: PIPELINE RACES
  // The counterexamples of the pipeline protocol model, each lined up in a fresh set of its
  // own over a range of offsets. Lines are tagged by case, round and way.
  function automatic mkc_line_addr_t race_line_of(int set, int round, int index);
    return {STORED_TAG_W'(1000 * round + index + 1), SET_BITS'(set)};
  endfunction

  // Every way of the set is given a line, held by nobody.
  task automatic fill_set(int set, int round, int ways);
    for (int w = 0; w < ways; w++) begin
      issue(HN_OP_READ_SHARED, 0, race_line_of(set, round, w), -1);
    end
    wait_idle();
    for (int w = 0; w < ways; w++) begin
      if (golden_way(race_line_of(set, round, w)) != w) begin
        fail($sformatf("set %0d line %0d not in way %0d after the fill", set, w, w));
      end
    end
  endtask

  // Scripted requests that go in consecutive cycles from the cycle given.
  task automatic issue_at(mkc_hn_op_e op, mkc_hn_port_t port, mkc_line_addr_t line_addr,
                          longint at);
    mkc_hn_request_t request = '0;
    request.valid     = 1'b1;
    request.op        = op;
    request.port      = port;
    request.line_addr = line_addr;
    requests++;
    scripted.push_back(request);
    scripted_at.push_back(at);
  endtask

  task automatic wait_scripted();
    while (scripted.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic check_race_way(int round, int way, string what);
    if (race_flat < 0 || tk_load_way[race_flat] < 0) begin
      fail($sformatf("round %0d: the racing request was never loaded", round));
    end else if (tk_load_way[race_flat] == way) begin
      fail($sformatf("round %0d: tracker %0d took way %0d, %s", round, race_flat, way, what));
    end
  endtask

  // a. A's update is queued and its head would be written while B reads the set. B takes A's
  //    way only if the write leaves the queue before B merges.
  task automatic run_race_drain();
    longint base;
    int     set;
    int     a_flat;
    int     round = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        set = (37 * round + 5) % SF_SETS;
        write_release_at = NEVER;
        issue(HN_OP_READ_SHARED, 0, race_line_of(set, round, 0), -1);
        repeat (12) @(posedge clk);
        a_flat = last_taken(race_line_of(set, round, 0));
        if (a_flat < 0 || tk_state[a_flat] != TK_WRITING) begin
          fail($sformatf("round %0d: A's update is not waiting", round));
        end
        #1;
        base = cycle + 2;
        race_line = race_line_of(set, round, 0);
        race_mine = race_line_of(set, round, 1);
        issue_at(HN_OP_READ_SHARED, 1, race_mine, base);
        write_release_at = base + longint'(offset);
        wait_scripted();
        wait_idle();
        check_race_way(round, int'(tk_write[a_flat].way), "which A allocated");
        race_flat = -1;
        race_mine = '1;
        round++;
      end
    end
    write_release_at = 0;
  endtask

  // b. A bridge write of a line in a full set invalidates its way in the cycle B, an allocating
  //    request of the set, merges. A snoop stall then keeps B in compare after A has freed, so
  //    only the ways written since the merge stand between B and a stale victim.
  task automatic run_race_dirty();
    longint base;
    int     set;
    int     round = 0;
    for (int offset = 1; offset <= 3; offset++) begin
      for (int stall = 0; stall <= 4; stall += 2) begin
        set = (41 * round + 3) % SF_SETS;
        fill_set(set, round, SF_WAYS);
        // A holds line 0 with its write queued behind the lookup
        write_release_at = NEVER;
        issue(HN_OP_WR_FULL, IO_PORT, race_line_of(set, round, 0), -1);
        repeat (12) @(posedge clk);
        #1;
        base = cycle + 2;
        race_line = race_line_of(set, round, 0);
        race_mine = race_line_of(set, round, SF_WAYS);
        // C snoops line 1 ahead of B, so a stall holds B in compare
        issue_at(HN_OP_READ_UNIQUE, 1, race_line_of(set, round, 1), base);
        issue_at(HN_OP_READ_SHARED, 2 % NUM_CPU_PORTS, race_mine, base);
        write_release_at = base + 1 + longint'(offset);
        stall_from  = base + 4;
        stall_until = base + 4 + longint'(stall);
        race_write_stage = 0;
        wait_scripted();
        wait_idle();
        // A write before the merge leaves the way free in B's view, and B may allocate it.
        if (race_write_stage >= 2) begin
          check_race_way(round, 0, "which A emptied after B's merge");
        end else if (race_flat >= 0 && tk_load_victim[race_flat] && tk_load_way[race_flat] == 0)
            begin
          fail($sformatf("round %0d: tracker %0d took way 0 as a victim after A emptied it",
                         round, race_flat));
        end
        race_flat = -1;
        race_mine = '1;
        round++;
      end
    end
    write_release_at = 0;
    stall_from  = 0;
    stall_until = 0;
  endtask

  // c. Two allocating misses to one set in consecutive cycles, with free ways and then with
  //    victims only.
  task automatic run_race_adjacent();
    int set;
    int first;
    int second;
    for (int round = 0; round < 16; round++) begin
      set = (43 * round + 7) % SF_SETS;
      if (round >= 8) fill_set(set, round, SF_WAYS);
      else if (round % 2 == 1) fill_set(set, round, round % SF_WAYS);
      #1;
      issue_at(HN_OP_READ_SHARED, 1, race_line_of(set, round, SF_WAYS), cycle + 2);
      issue_at(HN_OP_READ_UNIQUE, 2 % NUM_CPU_PORTS, race_line_of(set, round, SF_WAYS + 1),
               cycle + 2);
      wait_scripted();
      first  = last_taken(race_line_of(set, round, SF_WAYS));
      second = last_taken(race_line_of(set, round, SF_WAYS + 1));
      if (first >= 0 && second >= 0 && tk_taken_at[second] == tk_taken_at[first] + 1) races++;
      race_flat = second;
      repeat (12) @(posedge clk);
      check_race_way(round, tk_load_way[first], "which the miss a cycle ahead took");
      race_flat = -1;
      wait_idle();
    end
  endtask

  // d. A full set, and a request for line 0 in hazard, read or correct while C, a miss of the
  //    set, compares. The set's pointer is at way 0, so line 0 is the first candidate.
  task automatic run_race_flight();
    int set;
    int round = 0;
    for (int lag = 1; lag <= 3; lag++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        set = (47 * round + 11) % SF_SETS;
        fill_set(set, round, SF_WAYS);
        #1;
        race_line = race_line_of(set, round, 0);
        race_mine = race_line_of(set, round, SF_WAYS);
        issue_at(HN_OP_READ_SHARED, 1, race_mine, cycle + 2);
        issue_at(HN_OP_RD_SNAPSHOT, IO_PORT, race_line, cycle + 2 + longint'(lag));
        wait_scripted();
        wait_idle();
        check_race_way(round, 0, "whose line was in flight");
        race_flat = -1;
        race_mine = '1;
        round++;
      end
    end
  endtask

  // MODEL RESET
  // Everything in flight is dropped, and the pipeline clears the filter again.
  task automatic model_reset();
    home_pool.delete();
    io_write_pool.delete();
    write_fifo.delete();
    scripted.delete();
    scripted_at.delete();
    expect_sec.delete();
    expect_ded.delete();
    for (int t = 0; t < int'(N); t++) begin
      tk_state[t]         = TK_FREE;
      tk_evict[t]         = -1;
      tk_hold_for[t]      = -1;
      tk_write_pending[t] = 1'b0;
      tk_loaded_once[t]   = 1'b0;
      tk_gave_up[t]       = 1'b0;
      tk_reserved_set[t]  = -1;
      tk_reserved_way[t]  = -1;
      tk_load_way[t]      = -1;
      tk_load_victim[t]   = 1'b0;
      if (t < int'(HOME_TRACKERS)) home_pool.push_back(t);
      else if (t < int'(EVICT_BASE)) io_write_pool.push_back(t);
    end
    for (int s = 0; s < SF_SETS; s++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        g_valid[s][w]      = 1'b0;
        g_tag[s][w]        = '0;
        g_presence[s][w]   = '0;
        g_exclusive[s][w]  = 1'b0;
        g_reserved[s][w]   = -1;
        g_touch[s][w]      = -1000;
        g_bad[s][w]        = 1'b0;
      end
    end
    in_pl_request_q  = '0;
    tk_pl_sf_write_q = '0;
    tk_all_free      = '0;
    sn_pl_ready_q    = 1'b1;

    for (int s = 0; s < SF_SETS; s++) g_pointer[s] = 0;
    stall_left    = 0;
    last_line     = '1;
    last_taken_at = -10;
    moved_at      = cycle;
  endtask

  task automatic wait_clear();
    fork
      begin
        wait (pl_in_init_done_q);
      end
      begin
        repeat (SF_SETS / 4 + 16) @(posedge clk);
        if (!pl_in_init_done_q) fail("snoop filter clear not done by cycle SF_SETS/4 + 16");
      end
    join_any
    wait (pl_in_init_done_q);
    disable fork;
  endtask

  // DIRECTED: RESETS IN TRAFFIC
  task automatic run_resets();
    for (int round = 0; round < 3; round++) begin
      generator_enable = 1;
      repeat ($urandom_range(500, 3000)) @(posedge clk);
      @(negedge clk);
      rst_n            = 1'b0;
      generator_enable = 0;
      model_reset();
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #1 rst_n = 1'b1;
      wait_clear();
    end
    generator_enable = 1;
    wait (issued >= requests);
  endtask

  // DIRECTED: THROUGHPUT OF ALLOCATING MISSES (design review H5)
  // The rate is measured once the pipeline, the trackers and the bank queues are in steady
  // state, and the target is one request per cycle.
  task automatic run_throughput();
    longint start_cycle;
    int     start_taken;
    int     start_victims;
    real    rate;
    repeat (warmup) @(posedge clk);
    start_cycle   = cycle;
    start_taken   = taken_count;
    start_victims = victims;
    peak_level    = 0;
    repeat (measure) @(posedge clk);
    rate = real'(taken_count - start_taken) / real'(cycle - start_cycle);
    $display("RESULT home_pipeline_throughput requests_per_cycle=%0.4f (%0d in %0d cycles)", rate,
             taken_count - start_taken, cycle - start_cycle);
    $display("RESULT deepest bank queue %0d of %0d", peak_level, SF_QUEUE_DEPTH);
    if (rate < 1.0) fail($sformatf("pipeline takes %0.4f requests per cycle, target 1", rate));
    if (victims != start_victims) fail("a victim was taken during the measurement");
    requests = issued;
  endtask

  // MAIN

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests)) requests = 20000;
    if (!$value$plusargs("p_request=%d", p_request)) p_request = 70;
    if (!$value$plusargs("p_stall=%d", p_stall)) p_stall = 20;
    if (!$value$plusargs("p_abandon=%d", p_abandon)) p_abandon = 0;
    if (!$value$plusargs("p_long=%d", p_long)) p_long = 5;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 8;
    if (!$value$plusargs("set_pool=%d", set_pool)) set_pool = 6;
    if (!$value$plusargs("tag_pool=%d", tag_pool)) tag_pool = SF_WAYS + 3;
    if (!$value$plusargs("drain=%d", drain_limit)) drain_limit = 50000;
    if (!$value$plusargs("set_step=%d", set_step)) set_step = 5;
    if (!$value$plusargs("p_repeat=%d", p_repeat)) p_repeat = 5;
    if (!$value$plusargs("p_fail=%d", p_fail)) p_fail = 5;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 500;
    if (!$value$plusargs("measure=%d", measure)) measure = 4000;
    void'($urandom(seed));
    if (set_pool > int'(SF_SETS)) set_pool = SF_SETS;
    if (test == "throughput") begin
      set_pool  = 0;
      p_request = 100;
      p_stall   = 0;
      p_long    = 0;
      lat_max   = 3;
    end
    // Four times the filter clear, the allocation bound and a long transaction with its write
    // and free. The eviction that a victim's requester waits for ends in a free of its own.
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 4 * (int'(SF_SETS) / 4 + 64 + LONG_DELAY + 2 * lat_max);
    end

    model_reset();

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // the filter clear must finish inside the specification's bound
    wait_clear();

    if (test == "ecc") begin
      requests = 0;
      run_ecc();
    end else if (test == "victim") begin
      requests = 0;
      run_victim();
    end else if (test == "reset") begin
      run_resets();
    end else if (test.substr(0, 4) == "race_") begin
      requests = 0;
      p_fail   = 0;
      p_long   = 0;
      p_stall  = 0;
      lat_max  = 0;
      if (test == "race_drain") run_race_drain();
      else if (test == "race_dirty") run_race_dirty();
      else if (test == "race_adjacent") run_race_adjacent();
      else if (test == "race_flight") run_race_flight();
      else fail($sformatf("unknown test %s", test));
      $display("RESULT home_pipeline_%s races=%0d", test, races);
      if (races == 0) fail("the race never reached its stage");
    end else begin
      generator_enable = 1;
      if (test == "throughput") begin
        run_throughput();
      end else begin
        wait (issued >= requests);
      end
    end

    // drain: every transaction must end
    fork
      begin
        wait_idle();
      end
      begin
        repeat (drain_limit) @(posedge clk);
        fail("transactions still open after the drain limit, the pipeline is stuck");
        dump_open();
      end
    join_any
    disable fork;

    $display("RESULT home_pipeline_%s requests=%0d loads=%0d hits=%0d allocations=%0d victims=%0d",
             test, issued, loads, hits, allocations, victims);
    $display("RESULT waits=%0d back_to_back=%0d overtakes=%0d give_ups=%0d/%0d snoops=%0d", waits,
             back_to_back, overtakes, give_ups_way, give_ups_evict, snoops);
    $display("RESULT forwards=%0d full_holds=%0d stall_cycles=%0d late_ways=%0d late_victims=%0d",
             forwards, full_holds, stall_cycles, higher_ways, late_victims);
    $display("RESULT cycles=%0d longest_quiet=%0d watchdog=%0d", cycle, longest_quiet, watchdog);

    // what each run is there to reach
    if (loads == 0) fail("no load was checked");
    if ($test$plusargs("need_waits") && (waits == 0 || back_to_back == 0)) begin
      fail("no request waited behind the one taken the cycle before");
    end
    if ($test$plusargs("need_full") && full_holds == 0) fail("no lookup waited for a full queue");
    if ($test$plusargs("need_forwards") && forwards == 0) fail("no lookup took a queued write");
    if ($test$plusargs("need_give_ups") && give_ups_way + give_ups_evict == 0) begin
      fail("no request gave its line away");
    end
    if ($test$plusargs("need_evict_give_ups") && give_ups_evict == 0) begin
      fail("no request gave its line away for want of an eviction tracker");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
