// Home ingress test with requester, pipeline, tracker and egress stand-ins and a pool model.
module tb_home_ingress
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

  localparam int C = NUM_CPU_PORTS;
  localparam int NP = C + 1;
  localparam int IO = C;
  localparam int LANES = C + 2;
  localparam int RD_LANE = C;
  localparam int WR_LANE = C + 1;
  localparam int HT = HOME_TRACKERS;
  localparam int WT = IO_WRITE_TRACKERS;
  localparam int NT = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int BEATS = LINE_BITS / DATA_WIDTH;
  localparam int CREDITS = 8;
  localparam int CHANNELS = LANES + 2 * NP;  // error channels: lanes, responses, data
  localparam int TAGS_PER_PORT = 5;  // outstanding per lane
  localparam int WRITE_TAGS_USED = (IO_WRITE_TAGS < 12) ? IO_WRITE_TAGS : 12;

  // CLOCK AND DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  io_link_rst_n;
  logic                  io_rxreq_rd_valid;
  mkc_fab_req_t          io_rxreq_rd;
  logic                  io_rxreq_rd_credit;
  logic                  io_rxreq_wr_valid;
  mkc_fab_req_t          io_rxreq_wr;
  logic                  io_rxreq_wr_credit;
  logic                  io_rxrsp_valid;
  mkc_fab_ack_t          io_rxrsp;
  logic                  io_rxrsp_credit;
  logic                  io_rxdat_valid;
  mkc_fab_wdat_t         io_rxdat;
  logic [DATA_WIDTH-1:0] io_rxdat_data;
  logic [STRB_W-1:0]     io_rxdat_mask;
  logic [POISON_W-1:0]   io_rxdat_poison;
  logic                  io_rxdat_credit;
  logic [C-1:0]          cpu_rxreq_valid;
  mkc_chi_req_t          cpu_rxreq [C];
  logic [C-1:0]          cpu_rxreq_credit;
  logic [C-1:0]          cpu_rxrsp_valid;
  mkc_chi_rsp_t          cpu_rxrsp [C];
  logic [C-1:0]          cpu_rxrsp_credit;
  logic [C-1:0]          cpu_rxdat_valid;
  mkc_chi_wdat_t         cpu_rxdat [C];
  logic [DATA_WIDTH-1:0] cpu_rxdat_data [C];
  logic [POISON_W-1:0]   cpu_rxdat_poison [C];
  logic [C-1:0]          cpu_rxdat_credit;
  mkc_hn_request_t       in_pl_request_q;
  logic                  pl_in_ready_q;
  logic                  pl_in_init_done_q;
  logic [NT-1:0]         tk_all_free;
  mkc_hn_ack_t           in_tk_ack;
  logic                  in_tk_link_abort;
  logic                  in_all_link_down;
  logic                  tk_in_link_clean;
  logic [NT-1:0]         tk_in_answered_q;
  logic [NT-1:0]         tk_in_data_expected_q;
  logic [NT-1:0]         tk_in_ack_expected_q;
  mkc_hn_snoop_response_t in_sn_response [C];
  mkc_hn_snoop_expect_t  sn_in_expect_q [NT];
  mkc_hn_presence_t      sn_in_drop_q [NT];
  logic [C-1:0]          in_sn_dropped;
  mkc_hn_tracker_t       in_sn_dropped_id [C];
  mkc_hn_dbuf_write_t    in_dt_write;
  logic [DATA_WIDTH-1:0] in_dt_write_data;
  logic [STRB_W-1:0]     in_dt_write_mask;
  logic [POISON_W-1:0]   in_dt_write_poison;
  logic                  dt_in_write_ready;
  mkc_hn_retry_t         in_eg_retry_q [NP];
  logic [NP-1:0]         eg_in_retry_taken;
  logic [NP-1:0]         in_eg_credit_grant_q;
  logic [NP-1:0]         eg_in_credit_grant_taken;
  mkc_hn_err_event_t     in_rg_err [IN_ERR_PORTS];
  logic [CHANNELS-1:0]   in_rg_unexpected_q;
  logic [NP-1:0]         in_rg_poisoned_q;

  mkc_hn_ingress #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .IO_WRITE_TAGS     (IO_WRITE_TAGS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .io_link_rst_n            (io_link_rst_n),
    .slice_id                 (3'd0),
    .io_rxreq_rd_valid        (io_rxreq_rd_valid),
    .io_rxreq_rd              (io_rxreq_rd),
    .io_rxreq_rd_credit       (io_rxreq_rd_credit),
    .io_rxreq_wr_valid        (io_rxreq_wr_valid),
    .io_rxreq_wr              (io_rxreq_wr),
    .io_rxreq_wr_credit       (io_rxreq_wr_credit),
    .io_rxrsp_valid           (io_rxrsp_valid),
    .io_rxrsp                 (io_rxrsp),
    .io_rxrsp_credit          (io_rxrsp_credit),
    .io_rxdat_valid           (io_rxdat_valid),
    .io_rxdat                 (io_rxdat),
    .io_rxdat_data            (io_rxdat_data),
    .io_rxdat_mask            (io_rxdat_mask),
    .io_rxdat_poison          (io_rxdat_poison),
    .io_rxdat_credit          (io_rxdat_credit),
    .cpu_rxreq_valid          (cpu_rxreq_valid),
    .cpu_rxreq                (cpu_rxreq),
    .cpu_rxreq_credit         (cpu_rxreq_credit),
    .cpu_rxrsp_valid          (cpu_rxrsp_valid),
    .cpu_rxrsp                (cpu_rxrsp),
    .cpu_rxrsp_credit         (cpu_rxrsp_credit),
    .cpu_rxdat_valid          (cpu_rxdat_valid),
    .cpu_rxdat                (cpu_rxdat),
    .cpu_rxdat_data           (cpu_rxdat_data),
    .cpu_rxdat_poison         (cpu_rxdat_poison),
    .cpu_rxdat_credit         (cpu_rxdat_credit),
    .in_pl_request_q          (in_pl_request_q),
    .pl_in_ready_q            (pl_in_ready_q),
    .pl_in_init_done_q        (pl_in_init_done_q),
    .tk_all_free              (tk_all_free),
    .in_tk_ack                (in_tk_ack),
    .in_tk_link_abort         (in_tk_link_abort),
    .in_all_link_down         (in_all_link_down),
    .tk_in_link_clean         (tk_in_link_clean),
    .tk_in_answered_q         (tk_in_answered_q),
    .tk_in_data_expected_q    (tk_in_data_expected_q),
    .tk_in_ack_expected_q     (tk_in_ack_expected_q),
    .in_sn_response           (in_sn_response),
    .sn_in_expect_q           (sn_in_expect_q),
    .sn_in_drop_q             (sn_in_drop_q),
    .in_sn_dropped            (in_sn_dropped),
    .in_sn_dropped_id         (in_sn_dropped_id),
    .in_dt_write              (in_dt_write),
    .in_dt_write_data         (in_dt_write_data),
    .in_dt_write_mask         (in_dt_write_mask),
    .in_dt_write_poison       (in_dt_write_poison),
    .dt_in_write_ready        (dt_in_write_ready),
    .in_eg_retry_q            (in_eg_retry_q),
    .eg_in_retry_taken        (eg_in_retry_taken),
    .in_eg_credit_grant_q     (in_eg_credit_grant_q),
    .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
    .in_rg_err                (in_rg_err),
    .in_rg_unexpected_q       (in_rg_unexpected_q),
    .in_rg_poisoned_q         (in_rg_poisoned_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST STATE
  int unsigned cycle;
  int unsigned errors;
  int unsigned run_cycles;
  int unsigned link_resets;
  int unsigned main_resets;
  int unsigned ready_percent;
  int unsigned take_percent;
  bit          io_opcode_errors;        // undefined opcodes on the I/O lanes as well
  bit          burst_mode;              // runs of unexpected messages on every channel
  bit          burst_window;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // REQUESTER MODEL
  // Per port and tag: 0 idle, 1 queued, 2 at the home, 3 refused, 4 in a transaction.
  typedef struct {
    int          state;
    mkc_hn_op_e  op;
    logic [LINE_ADDR_W-1:0] line;
    int          tracker;
    bit          ack_pending;   // acknowledge sent, not yet applied
    int          ack_tracker;
    int unsigned ack_cycle;     // cycle the acknowledge was applied
  } tag_t;

  typedef struct {
    int tag;
    bit reserved;
  } send_t;

  typedef struct {
    int tag;
    int beat;
    bit last;
    logic [DATA_WIDTH-1:0] data;
    logic [POISON_W-1:0] poison;
    bit snoop;
    int tracker;  // snoop data only
    bit dropped;  // snoop data of a response that counts as without data
    bit stray;    // names no tracker or tag, dropped as unexpected
  } flit_t;

  typedef struct {
    int tag;
    bit bad;
  } ack_t;

  tag_t        tags [NP][256];
  send_t       lane_queue [LANES][$];
  flit_t       flit_queue [NP][$];
  ack_t        ack_queue [NP][$];
  ack_t        ack_flight [NP][$];     // sent acknowledges in order, checked at in_tk_ack
  mkc_hn_id_t  snoop_flight [C][$];
  bit          force_send [LANES];     // first access after a reset
  int          refusals [NP][$];       // refused tags in refusal order, as the requester keeps them
  int          grant_count [NP];
  int          lane_credits [LANES];
  int          rsp_credits [NP];
  int          dat_credits [NP];
  longint      lane_given [LANES];
  longint      lane_spent [LANES];
  longint      rsp_given [NP];
  longint      rsp_spent [NP];
  longint      dat_given [NP];
  longint      dat_spent [NP];
  int          expected_errors [NP];
  int          seen_errors [NP];
  bit          link_down;              // the bridge is in reset or waiting for credits
  int unsigned first_credit_cycle;

  function automatic int lane_of(int port, mkc_hn_op_e op);
    if (port != IO) return port;
    return (op == HN_OP_WR_FULL || op == HN_OP_WR_PARTIAL || op == HN_OP_WR_NOSNOOP) ?
        WR_LANE : RD_LANE;
  endfunction

  function automatic bit needs_ack(int port, mkc_hn_op_e op);
    if (port == IO) return lane_of(port, op) == WR_LANE;
    return op == HN_OP_READ_SHARED || op == HN_OP_READ_UNIQUE || op == HN_OP_CLEAN_UNIQUE;
  endfunction

  function automatic int outstanding(int lane);
    int count;
    int port;
    count = 0;
    port  = (lane >= C) ? IO : lane;
    for (int t = 0; t < 256; t++) begin
      if (tags[port][t].state != 0 && lane_of(port, tags[port][t].op) == lane) count++;
    end
    return count;
  endfunction

  // a free tag of the lane, or -1
  function automatic int pick_tag(int lane);
    int base;
    int span;
    int port;
    port = (lane >= C) ? IO : lane;
    if (lane == WR_LANE) begin
      base = 0;
      span = WRITE_TAGS_USED;
    end else if (lane == RD_LANE) begin
      base = IO_WRITE_TAGS;
      span = 12;
    end else begin
      base = 0;
      span = 12;
    end
    for (int tries = 0; tries < 8; tries++) begin
      int t;
      t = base + $urandom_range(span - 1);
      if (tags[port][t].state == 0 && !tags[port][t].ack_pending) return t;
    end
    return -1;
  endfunction

  // POOL MODEL
  // The specification's pools, updated from the events the bench sees. Trackers that free
  // in one cycle are given out at once, so the model never holds back a grant the home may
  // send.
  typedef struct {
    int port;
    int tag;
    bit assigned;
    bit reserve;
  } refusal_t;

  refusal_t    home_order [$];
  refusal_t    write_order [$];
  int          home_shared_free;
  bit          reserve_free [NP];
  int          write_free;
  int          assigned_count [NP];     // per port, refusals of either pool with a tracker
  refusal_t    port_order [NP][$];      // per port, refusals of either pool not yet granted
  int          granted_seen [NP];

  task automatic pool_reset();
    home_order.delete();
    write_order.delete();
    home_shared_free = HT - NP;
    write_free = WT;
    for (int p = 0; p < NP; p++) begin
      reserve_free[p]   = 1'b1;
      assigned_count[p] = 0;
      granted_seen[p]   = 0;
      port_order[p].delete();
    end
  endtask

  function automatic bit home_waiting();
    foreach (home_order[i]) if (!home_order[i].assigned) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit write_waiting();
    foreach (write_order[i]) if (!write_order[i].assigned) return 1'b1;
    return 1'b0;
  endfunction

  task automatic give_shared();
    foreach (home_order[i]) begin
      if (!home_order[i].assigned) begin
        home_order[i].assigned = 1'b1;
        assigned_count[home_order[i].port]++;
        if ($test$plusargs("pooltrace")) $display("cyc %0d   shared to port %0d tag %0d", cycle,
                                                  home_order[i].port, home_order[i].tag);
        return;
      end
    end
    home_shared_free++;
  endtask

  task automatic give_reserve(int port);
    foreach (home_order[i]) begin
      if (!home_order[i].assigned && home_order[i].port == port) begin
        home_order[i].assigned = 1'b1;
        home_order[i].reserve  = 1'b1;
        assigned_count[port]++;
        return;
      end
    end
    reserve_free[port] = 1'b1;
  endtask

  task automatic give_write();
    foreach (write_order[i]) begin
      if (!write_order[i].assigned) begin
        write_order[i].assigned = 1'b1;
        assigned_count[IO]++;
        return;
      end
    end
    write_free++;
  endtask

  task automatic pool_free(int t);
    if ($test$plusargs("pooltrace")) $display("cyc %0d free %0d", cycle, t);
    if (t < HT) begin
      if (t < NP) give_reserve(t);
      else give_shared();
    end else if (t < HT + WT) begin
      give_write();
    end
  endtask

  task automatic pool_refuse(int port, int tag, bit write);
    refusal_t r;
    if ($test$plusargs("pooltrace")) $display("cyc %0d refuse port %0d tag %0d w%0d shared %0d res %0d",
                                              cycle, port, tag, write, home_shared_free, reserve_free[port]);
    r = '{port: port, tag: tag, assigned: 1'b0, reserve: write};
    port_order[port].push_back(r);
    r.reserve = 1'b0;
    if (write) begin
      if (write_free > 0 && !write_waiting()) begin
        write_free--;
        r.assigned = 1'b1;
        assigned_count[port]++;
      end
      write_order.push_back(r);
    end else begin
      bit port_waits;
      port_waits = 1'b0;
      foreach (home_order[i]) if (!home_order[i].assigned && home_order[i].port == port) port_waits = 1;
      if (reserve_free[port] && !port_waits) begin
        reserve_free[port] = 1'b0;
        r.assigned = 1'b1;
        r.reserve  = 1'b1;
        assigned_count[port]++;
      end else if (home_shared_free > 0 && !home_waiting()) begin
        home_shared_free--;
        r.assigned = 1'b1;
        assigned_count[port]++;
      end
      home_order.push_back(r);
    end
  endtask

  // a resend reached the pipeline on tracker t
  task automatic pool_resend(int port, int tag, bit write, int t);
    int found;
    if ($test$plusargs("pooltrace")) $display("cyc %0d resend port %0d tag %0d on %0d", cycle, port, tag, t);
    found = -1;
    if (write) begin
      foreach (write_order[i]) if (write_order[i].port == port && write_order[i].tag == tag) found = i;
      if (found < 0 || !write_order[found].assigned) begin
        fail($sformatf("write resend of tag %0d on tracker %0d without a tracker reserved", tag, t));
      end else begin
        write_order.delete(found);
      end
    end else begin
      foreach (home_order[i]) if (home_order[i].port == port && home_order[i].tag == tag) found = i;
      if (found < 0 || !home_order[found].assigned) begin
        fail($sformatf("port %0d resend of tag %0d on tracker %0d without a tracker reserved", port,
                       tag, t));
      end else begin
        if (t < NP && t != port) fail($sformatf("port %0d resend on the reserve of port %0d", port, t));
        // The reserve and a shared tracker are interchangeable for the oldest refusal of a
        // port, so the model follows the home's choice and keeps its counts.
        if (t == port && !home_order[found].reserve) begin
          if (!reserve_free[port]) fail($sformatf("port %0d resend on its busy reserve", port));
          reserve_free[port] = 1'b0;
          give_shared();
        end else if (t != port && home_order[found].reserve) begin
          if (home_shared_free <= 0) fail($sformatf("port %0d resend on a shared tracker none free", port));
          home_shared_free--;
          give_reserve(port);
        end
        home_order.delete(found);
      end
    end
  endtask

  task automatic pool_accept(int port, bit write, int t);
    if ($test$plusargs("pooltrace")) $display("cyc %0d accept port %0d on %0d", cycle, port, t);
    if (write) begin
      if (write_free <= 0 || write_waiting()) begin
        fail($sformatf("new write accepted on tracker %0d with %0d free and refusals waiting %0d", t,
                       write_free, write_waiting()));
      end
      write_free--;
    end else begin
      if (t < NP) fail($sformatf("new request of port %0d on reserve tracker %0d", port, t));
      if (home_shared_free <= 0 || home_waiting()) begin
        fail($sformatf("new request of port %0d accepted with %0d shared free, refusals waiting %0d",
                       port, home_shared_free, home_waiting()));
      end
      home_shared_free--;
    end
  endtask

  task automatic pool_link_drop();
    for (int i = home_order.size() - 1; i >= 0; i--) begin
      if (home_order[i].port == IO) begin
        if (home_order[i].assigned) begin
          if (home_order[i].reserve) reserve_free[IO] = 1'b1;
          else give_shared();
        end
        home_order.delete(i);
      end
    end
    foreach (write_order[i]) if (write_order[i].assigned) give_write();
    write_order.delete();
    assigned_count[IO] = 0;
    granted_seen[IO]   = 0;
    port_order[IO].delete();
  endtask

  // A grant resends the port's oldest refusal, so that refusal must hold a tracker.
  task automatic pool_grant(int port);
    refusal_t r;
    int       found;
    bit       write;
    if (port_order[port].size() == 0) begin
      fail($sformatf("credit grant to port %0d with no refusal waiting", port));
      return;
    end
    r     = port_order[port].pop_front();
    write = r.reserve;
    found = -1;
    if (write) begin
      foreach (write_order[i]) if (found < 0 && write_order[i].port == port && write_order[i].tag == r.tag) found = i;
      if (found >= 0 && !write_order[found].assigned) found = -2;
    end else begin
      foreach (home_order[i]) if (found < 0 && home_order[i].port == port && home_order[i].tag == r.tag) found = i;
      if (found >= 0 && !home_order[found].assigned) found = -2;
    end
    if (found < 0) begin
      fail($sformatf("credit grant to port %0d for its oldest refusal, tag %0d %s, with no tracker reserved for it",
                     port, r.tag, write ? "write" : "read"));
    end
    if (port == IO) io_granted++;
  endtask

  // TRACKER STAND-IN
  // 0 idle, 1 flags stale, 2 before grant, 3 data, 4 before answer, 5 acknowledge, 6 before free
  typedef struct {
    int          phase;
    int          timer;
    int          port;
    int          tag;
    mkc_hn_op_e  op;
    bit          abandoned;
    int          flits;
  } tracker_t;

  tracker_t    trk [NT];
  bit          answered [NT];
  bit          data_expected [NT];
  bit          ack_expected [NT];
  bit          free_now [NT];

  function automatic mkc_hn_tracker_t tracker_id(int t);
    mkc_hn_tracker_t id;
    id.kind  = (t < HT) ? HN_KIND_HOME : HN_KIND_IO_WRITE;
    id.index = mkc_hn_index_t'((t < HT) ? t : t - HT);
    return id;
  endfunction

  function automatic int flat_of(mkc_hn_tracker_t id);
    return mkc_hn_flat(id, HT, WT);
  endfunction

  task automatic tracker_start(int t, int port, int tag, mkc_hn_op_e op);
    if (trk[t].phase != 0) fail($sformatf("tracker %0d given out while busy", t));
    trk[t] = '{phase: 1, timer: $urandom_range(3), port: port, tag: tag, op: op, abandoned: 0,
               flits: 0};
  endtask

  task automatic tracker_step(int t);
    if (trk[t].phase == 0) return;

    // The home sends the bridge no grant or completion from the link reset on, so a
    // bridge tracker that would do so waits for the abort.
    if (trk[t].port == IO && link_down && !trk[t].abandoned &&
        (trk[t].phase == 2 || trk[t].phase == 4) && trk[t].timer == 0) begin
      return;
    end
    if (trk[t].timer > 0) begin
      trk[t].timer--;
      return;
    end
    case (trk[t].phase)
      1: begin
        answered[t]      = 1'b0;
        data_expected[t] = 1'b0;
        ack_expected[t]  = 1'b0;
        trk[t].phase     = 2;
        trk[t].timer     = $urandom_range(6);
      end
      2: begin
        bit granted;
        granted = (trk[t].port == IO && lane_of(IO, trk[t].op) == WR_LANE) ||
                  (trk[t].op == HN_OP_WRITE_BACK && chance(70));
        if (trk[t].abandoned) begin
          trk[t].phase = 6;
        end else if (granted) begin
          data_expected[t] = 1'b1;
          trk[t].phase     = 3;
          for (int b = 0; b < BEATS; b++) begin
            flit_t f;
            f.tag    = trk[t].tag;
            f.beat   = b;
            f.last   = (b == BEATS - 1);
            f.data   = {$urandom, $urandom, $urandom, $urandom};
            f.data[31:0] = {8'(t), 8'(trk[t].tag), 8'(b), 8'hA5};
            f.poison = chance(10) ? POISON_W'($urandom) : '0;
            f.snoop  = 1'b0;
            f.dropped = 1'b0;
            f.stray   = 1'b0;
            f.tracker = t;
            flit_queue[trk[t].port].push_back(f);
          end
        end else begin
          trk[t].phase = 4;
          trk[t].timer = $urandom_range(8);
        end
      end
      3: begin
        if (trk[t].abandoned) begin
          data_expected[t] = 1'b0;
          trk[t].phase     = 6;
        end
      end
      4: begin
        if (trk[t].abandoned) begin
          trk[t].phase = 6;
        end else begin
          answered[t] = 1'b1;
          answer(trk[t].port, trk[t].tag);
          if (needs_ack(trk[t].port, trk[t].op)) begin
            ack_expected[t] = 1'b1;
            trk[t].phase    = 5;
          end else begin
            trk[t].phase = 6;
            trk[t].timer = $urandom_range(4);
          end
        end
      end
      5: begin
        if (trk[t].abandoned) trk[t].phase = 6;
      end
      6: begin
        if (snoop_busy[t]) return;
        trk[t].phase     = 0;
        free_now[t]      = 1'b1;
        data_expected[t] = 1'b0;
        ack_expected[t]  = 1'b0;
      end
      default: ;
    endcase
  endtask

  // the requester's answer: a read or completion ends, or the acknowledge is queued
  task automatic answer(int port, int tag);
    if (tags[port][tag].state != 4) begin
      fail($sformatf("answer for port %0d tag %0d in state %0d", port, tag, tags[port][tag].state));
      return;
    end
    if (needs_ack(port, tags[port][tag].op)) begin
      ack_queue[port].push_back('{tag: tag, bad: 1'b0});
    end else begin
      tags[port][tag].state = 0;
    end
  endtask

  // EXPECTED DATA WRITES
  typedef struct {
    int tracker;
    int beat;
    bit last;
    logic [DATA_WIDTH-1:0] data;
    logic [POISON_W-1:0] poison;
  } write_t;

  write_t      write_expect [NP][$];
  write_t      snoop_expect [NP][$];     // snoop data sent, in port order
  bit          snoop_busy [NT];          // a snoop line is expected for the tracker
  bit          drop_busy [NT];           // the line is dropped
  int          drop_expect [C][$];       // trackers of the dropped lines sent, in port order
  int          drop_clear [C][$];        // lines ended this cycle, cleared after the edge
  int unsigned drops_seen;
  int unsigned snoop_clear_at [NT];
  bit          line_poison [NP];
  int          poison_expected;

  // EVENT LATENCY
  // The registers set a status bit in the cycle after the ingress reports its event, and the
  // bit must be set no later than 16 cycles after the message is at the port.
  localparam int unsigned REPORT_BOUND = 15;

  int unsigned bad_at [CHANNELS][$];     // cycles the injected unexpected messages were sent
  int unsigned poison_at [NP][$];        // cycles the last flits of poisoned lines were sent
  bit          send_poison [NP];
  int unsigned latency_max;
  int unsigned strays_sent;
  int          poison_seen;

  // COUNTS
  int unsigned accepted;
  int unsigned resent;
  int unsigned retries;
  int unsigned acks_applied;
  int unsigned flits_written;
  int unsigned snoop_written;
  int unsigned waits_checked;
  int unsigned io_accepted [2];         // I/O reads, writes
  int unsigned io_refused [2];
  int unsigned io_resent [2];
  int unsigned io_granted;
  int unsigned io_write_reuse;          // a write tag accepted again after its acknowledge
  int unsigned bad_sent [LANES];

  // undefined opcodes sent, matched to the error log by tag and line
  typedef struct {
    int lane;
    int tag;
    logic [LINE_ADDR_W-1:0] line;
  } bad_request_t;

  int unsigned bad_logged [LANES];

  bad_request_t bad_requests [NP][$];

  task automatic models_reset();
    for (int p = 0; p < NP; p++) begin
      for (int t = 0; t < 256; t++) tags[p][t] = '{state: 0, op: HN_OP_READ_SHARED, line: '0,
                                                   tracker: -1, ack_pending: 0, ack_tracker: -1,
                                                   ack_cycle: 0};
      flit_queue[p].delete();
      if (p < C) snoop_flight[p].delete();
      ack_queue[p].delete();
      ack_flight[p].delete();
      refusals[p].delete();
      write_expect[p].delete();
      snoop_expect[p].delete();
      if (p < C) drop_expect[p].delete();
      if (p < C) drop_clear[p].delete();
      grant_count[p] = 0;
      rsp_credits[p] = 0;
      dat_credits[p] = 0;
      rsp_given[p] = 0;
      rsp_spent[p] = 0;
      dat_given[p] = 0;
      dat_spent[p] = 0;
      line_poison[p] = 0;
      send_poison[p] = 0;
      poison_at[p].delete();
      bad_requests[p].delete();
    end
    for (int c = 0; c < CHANNELS; c++) bad_at[c].delete();
    for (int l = 0; l < LANES; l++) begin
      lane_queue[l].delete();
      lane_credits[l] = 0;
      lane_given[l] = 0;
      lane_spent[l] = 0;
    end
    for (int t = 0; t < NT; t++) begin
      trk[t] = '{phase: 0, timer: 0, port: 0, tag: 0, op: HN_OP_READ_SHARED, abandoned: 0, flits: 0};
      answered[t] = 1'b0;
      data_expected[t] = 1'b0;
      ack_expected[t] = 1'b0;
      if (drop_busy[t]) begin
        drop_busy[t]    = 1'b0;
        snoop_busy[t]   = 1'b0;
        sn_in_drop_q[t] = '0;
      end
    end
    pool_reset();
  endtask

  // the bridge forgets everything at its reset
  task automatic bridge_reset();
    for (int t = 0; t < 256; t++) begin
      tags[IO][t].state = 0;
      tags[IO][t].ack_pending = 0;
    end
    lane_queue[RD_LANE].delete();
    lane_queue[WR_LANE].delete();
    flit_queue[IO].delete();
    ack_queue[IO].delete();
    refusals[IO].delete();
    write_expect[IO].delete();
    grant_count[IO] = 0;
    lane_credits[RD_LANE] = 0;
    lane_credits[WR_LANE] = 0;
    rsp_credits[IO] = 0;
    dat_credits[IO] = 0;
    lane_given[RD_LANE] = 0;
    lane_given[WR_LANE] = 0;
    lane_spent[RD_LANE] = 0;
    lane_spent[WR_LANE] = 0;
    rsp_given[IO] = 0;
    rsp_spent[IO] = 0;
    dat_given[IO] = 0;
    dat_spent[IO] = 0;
    line_poison[IO] = 0;
    send_poison[IO] = 0;
  endtask

  // DRIVE
  // Inputs change on the falling edge, and outputs are read just after, for the cycle that
  // ends at the next rising edge.
  bit          traffic_on;
  bit          abort_seen;
  int unsigned link_low_until;
  bit          drop_pending;
  int unsigned drop_at;

  task automatic drive_idle();
    io_rxreq_rd_valid = 1'b0;
    io_rxreq_wr_valid = 1'b0;
    io_rxrsp_valid    = 1'b0;
    io_rxdat_valid    = 1'b0;
    io_rxreq_rd       = '0;
    io_rxreq_wr       = '0;
    io_rxrsp          = '0;
    io_rxdat          = '0;
    io_rxdat_data     = '0;
    io_rxdat_mask     = '0;
    io_rxdat_poison   = '0;
    cpu_rxreq_valid   = '0;
    cpu_rxrsp_valid   = '0;
    cpu_rxdat_valid   = '0;
    for (int p = 0; p < C; p++) begin
      cpu_rxreq[p]        = '0;
      cpu_rxrsp[p]        = '0;
      cpu_rxdat[p]        = '0;
      cpu_rxdat_data[p]   = '0;
      cpu_rxdat_poison[p] = '0;
    end
  endtask

  task automatic send_lane(int lane);
    send_t s;
    int    port;
    tag_t  r;
    port = (lane >= C) ? IO : lane;
    if (lane_queue[lane].size() == 0) return;
    s = lane_queue[lane][0];
    if (!s.reserved && lane_credits[lane] == 0) return;
    void'(lane_queue[lane].pop_front());
    if (!s.reserved) begin
      lane_credits[lane]--;
      lane_spent[lane]++;
    end
    r = tags[port][s.tag];
    if (lane < C) begin
      cpu_rxreq_valid[lane]        = 1'b1;
      cpu_rxreq[lane].opcode       = mkc_chi_op_e'(r.op);
      cpu_rxreq[lane].reserved     = s.reserved;
      cpu_rxreq[lane].tag          = 8'(s.tag);
      cpu_rxreq[lane].line_addr    = r.line;
      if (r.state == 5) begin
        // injected undefined opcode, dropped by the home
        cpu_rxreq[lane].opcode = mkc_chi_op_e'(3'd6);
        tags[port][s.tag].state = 0;
        expected_errors[port]++;
        bad_sent[lane]++;
        bad_requests[port].push_back('{lane: lane, tag: s.tag, line: r.line});
        bad_at[lane].push_back(cycle);
        return;
      end
    end else begin
      mkc_fab_req_t q;
      q = '0;
      q.opcode    = (r.op == HN_OP_RD_SNAPSHOT) ? FAB_RD_SNAPSHOT :
                    (r.op == HN_OP_RD_NOSNOOP) ? FAB_RD_NOSNOOP :
                    (r.op == HN_OP_WR_FULL) ? FAB_WR_FULL :
                    (r.op == HN_OP_WR_PARTIAL) ? FAB_WR_PARTIAL : FAB_WR_NOSNOOP;
      q.reserved  = s.reserved;
      q.tag       = 8'(s.tag);
      q.line_addr = r.line;
      q.relaxed   = 1'($urandom);
      if (r.state == 5) begin
        // injected opcode the lane does not define, dropped by the home
        if (lane == RD_LANE) q.opcode = mkc_fab_op_e'(3'($urandom_range(7, 2)));
        else q.opcode = mkc_fab_op_e'(chance(40) ? 3'($urandom_range(1)) : 3'($urandom_range(7, 5)));
      end
      if ($test$plusargs("pooltrace")) $display("cyc %0d send lane %0d tag %0d res %0d opcode %0d state %0d",
                                                cycle, lane, s.tag, s.reserved, q.opcode, r.state);
      if (lane == RD_LANE) begin
        io_rxreq_rd_valid = 1'b1;
        io_rxreq_rd       = q;
      end else begin
        io_rxreq_wr_valid = 1'b1;
        io_rxreq_wr       = q;
      end
      if (r.state == 5) begin
        tags[port][s.tag].state = 0;
        expected_errors[port]++;
        bad_sent[lane]++;
        bad_requests[port].push_back('{lane: lane, tag: s.tag, line: r.line});
        bad_at[lane].push_back(cycle);
        return;
      end
    end
    tags[port][s.tag].state = 2;
  endtask

  task automatic drive();
    drive_idle();
    if (!(rst_n && pl_in_init_done_q)) return;

    // new requests
    for (int l = 0; l < LANES; l++) begin
      int port;
      port = (l >= C) ? IO : l;
      if (port == IO && link_down) continue;
      if (traffic_on && (force_send[l] || chance(35)) &&
          outstanding(l) < ((l == WR_LANE) ? WRITE_TAGS_USED : TAGS_PER_PORT)) begin
        int t;
        t = pick_tag(l);
        if (t >= 0) begin
          mkc_hn_op_e op;
          if (l == WR_LANE) op = mkc_hn_op_e'(HN_OP_WR_FULL + $urandom_range(2));
          else if (l == RD_LANE) op = mkc_hn_op_e'(HN_OP_RD_SNAPSHOT + $urandom_range(1));
          else op = mkc_hn_op_e'($urandom_range(4));
          tags[port][t].state = 1;
          tags[port][t].op    = op;
          tags[port][t].line  = LINE_ADDR_W'({$urandom, $urandom});
          if ((l < C || io_opcode_errors) && chance(burst_window ? 40 : 1)) begin
            tags[port][t].state = 5;
          end
          lane_queue[l].push_back('{tag: t, reserved: 1'b0});
          if (force_send[l] && lane_credits[l] == 0) fail($sformatf("lane %0d has no credit", l));
          force_send[l] = 1'b0;
        end
      end
      send_lane(l);
    end

    // acknowledges and injected stray ones
    for (int p = 0; p < NP; p++) begin
      if (p == IO && link_down) continue;
      if (p < C && traffic_on && chance(burst_window ? 100 : 1)) begin
        int t;
        t = 200 + $urandom_range(40);
        if (tags[p][t].state == 0 && !tags[p][t].ack_pending) ack_queue[p].push_back('{tag: t, bad: 1});
      end
      if (p == IO && traffic_on && burst_window) ack_queue[p].push_back('{tag: 250, bad: 1});
      if (ack_queue[p].size() > 0 && rsp_credits[p] > 0 && chance(burst_window ? 100 : 70)) begin
        ack_t a;
        a = ack_queue[p].pop_front();
        rsp_credits[p]--;
        rsp_spent[p]++;
        if (a.bad) begin
          expected_errors[p]++;
          bad_at[LANES+p].push_back(cycle);
        end else begin
          tags[p][a.tag].state       = 0;
          tags[p][a.tag].ack_pending = 1'b1;
          tags[p][a.tag].ack_tracker = tags[p][a.tag].tracker;
          ack_flight[p].push_back(a);
        end
        if (p == IO) begin
          if ($test$plusargs("pooltrace")) $display("cyc %0d ack port %0d tag %0d bad %0d", cycle, p,
                                                    a.tag, a.bad);
          io_rxrsp_valid  = 1'b1;
          io_rxrsp.commit = 1'($urandom);
          io_rxrsp.tag    = 8'(a.tag);
        end else begin
          cpu_rxrsp_valid[p] = 1'b1;
          cpu_rxrsp[p].kind  = CHI_COMP_ACK;
          cpu_rxrsp[p].id    = mkc_hn_id_t'(a.tag);
        end
      end else if (p < C && traffic_on && rsp_credits[p] > 0 && chance(5)) begin
        // a snoop response passes straight to the snoop unit
        rsp_credits[p]--;
        rsp_spent[p]++;
        cpu_rxrsp_valid[p]   = 1'b1;
        cpu_rxrsp[p].kind    = CHI_SNOOP_RESP;
        cpu_rxrsp[p].shared  = 1'($urandom);
        cpu_rxrsp[p].id      = mkc_hn_id_t'($urandom_range(HT - 1));
        snoop_flight[p].push_back(cpu_rxrsp[p].id);
      end
    end

    // snoop data, for a tracker past its own data whose snoop unit now wants it from p
    for (int p = 0; p < C; p++) begin
      if (traffic_on && chance(2)) begin
        int t;
        t = $urandom_range(HT + WT - 1);
        if (!snoop_busy[t] && (trk[t].phase == 4 || trk[t].phase == 5)) begin
          bit dropped;
          dropped = chance(25);
          snoop_busy[t] = 1'b1;
          if (dropped) begin
            drop_busy[t]       = 1'b1;
            sn_in_drop_q[t][p] = 1'b1;
          end else begin
            sn_in_expect_q[t].valid = 1'b1;
            sn_in_expect_q[t].port  = mkc_hn_port_t'(p);
          end
          if ($test$plusargs("pooltrace")) $display("cyc %0d snoop data of port %0d for %0d", cycle, p, t);
          for (int b = 0; b < BEATS; b++) begin
            flit_t f;
            f.tag     = 0;
            f.beat    = b;
            f.last    = (b == BEATS - 1);
            f.data    = {$urandom, $urandom, $urandom, $urandom};
            f.data[31:0] = {8'(t), 8'(p), 8'(b), 8'h5A};
            f.poison  = chance(10) ? POISON_W'($urandom) : '0;
            f.snoop   = 1'b1;
            f.tracker = t;
            f.dropped = dropped;
            f.stray   = 1'b0;
            flit_queue[p].push_back(f);
          end
        end
      end
    end

    // stray flits between lines: snoop data for a tracker kind that does not exist, WriteBack
    // data with tag bit 8 set, bridge data for a tag with no write
    for (int p = 0; p < NP; p++) begin
      if (p == IO && link_down) continue;
      if (traffic_on && burst_window) begin
        flit_t f;
        f = '{tag: 250, beat: 0, last: 1'b1, data: '0, poison: '0, snoop: 1'b0, tracker: 0,
              dropped: 1'b0, stray: 1'b1};
        if (p < C) f.snoop = chance(50);
        flit_queue[p].push_back(f);
      end
    end

    // data flits
    for (int p = 0; p < NP; p++) begin
      if (p == IO && link_down) continue;
      if (flit_queue[p].size() > 0 && dat_credits[p] > 0 && chance(burst_window ? 100 : 70)) begin
        flit_t f;
        int    t;
        f = flit_queue[p].pop_front();
        dat_credits[p]--;
        dat_spent[p]++;
        if (f.stray) begin
          t = 0;
          expected_errors[p]++;
          strays_sent++;
          bad_at[LANES+NP+p].push_back(cycle);
        end else if (f.snoop && f.dropped) begin
          t = f.tracker;
          if (f.last) drop_expect[p].push_back(t);
        end else if (f.snoop) begin
          t = f.tracker;
          snoop_expect[p].push_back('{tracker: t, beat: f.beat, last: f.last, data: f.data,
                                      poison: f.poison});
        end else begin
          t = tags[p][f.tag].tracker;
          write_expect[p].push_back('{tracker: t, beat: f.beat, last: f.last, data: f.data,
                                      poison: f.poison});
        end
        if (!f.stray && !f.dropped) begin
          send_poison[p] |= (|f.poison);
          if (f.last) begin
            if (send_poison[p]) begin
              poison_at[p].push_back(cycle);
              poison_expected++;
            end
            send_poison[p] = 1'b0;
          end
        end
        if (p == IO) begin
          if ($test$plusargs("pooltrace")) $display("cyc %0d flit port %0d tracker %0d tag %0d beat %0d",
                                                    cycle, p, f.tracker, f.tag, f.beat);
          io_rxdat_valid      = 1'b1;
          io_rxdat.tag        = 8'(f.tag);
          io_rxdat.beat       = 1'(f.beat);
          io_rxdat.last       = f.last;
          io_rxdat_data       = f.data;
          io_rxdat_mask       = {STRB_W{1'b1}} ^ STRB_W'($urandom);
          io_rxdat_poison     = f.poison;
        end else begin
          cpu_rxdat_valid[p]  = 1'b1;
          if ($test$plusargs("pooltrace")) $display("cyc %0d flit port %0d snoop %0d tracker %0d tag %0d", cycle, p, f.snoop, f.tracker, f.tag);
          cpu_rxdat[p].kind   = f.snoop ? CHI_SNOOP_DATA : CHI_WB_DATA;
          cpu_rxdat[p].id     = f.snoop ? mkc_hn_id_t'(tracker_id(f.tracker)) :
                                          mkc_hn_id_t'(f.tag);
          if (f.stray) cpu_rxdat[p].id = f.snoop ? mkc_hn_id_t'(9'h180) : mkc_hn_id_t'(9'h100 | f.tag);
          cpu_rxdat[p].beat   = 1'(f.beat);
          cpu_rxdat[p].last   = f.last;
          cpu_rxdat_data[p]   = f.data;
          cpu_rxdat_poison[p] = f.poison;
        end
      end
    end
  endtask

  // OBSERVE
  task automatic observe();
    // credits
    for (int l = 0; l < LANES; l++) begin
      bit credit;
      credit = (l < C) ? cpu_rxreq_credit[l] : (l == RD_LANE) ? io_rxreq_rd_credit :
                                                                io_rxreq_wr_credit;
      if (credit) begin
        lane_credits[l]++;
        lane_given[l]++;
        if (lane_given[l] == 1) force_send[l] = 1'b1;
        if (lane_given[l] > lane_spent[l] + CREDITS) fail($sformatf("lane %0d credit beyond 8", l));
      end
    end
    for (int p = 0; p < NP; p++) begin
      bit rc;
      bit dc;
      rc = (p < C) ? cpu_rxrsp_credit[p] : io_rxrsp_credit;
      dc = (p < C) ? cpu_rxdat_credit[p] : io_rxdat_credit;
      if (rc) begin
        rsp_credits[p]++;
        rsp_given[p]++;
        if (rsp_given[p] > rsp_spent[p] + CREDITS) fail($sformatf("port %0d response credit beyond 8", p));
      end
      if (dc) begin
        dat_credits[p]++;
        dat_given[p]++;
        if (dat_given[p] > dat_spent[p] + CREDITS) fail($sformatf("port %0d data credit beyond 8", p));
      end
      if (p == IO && (rc || dc) && link_down && first_credit_cycle == 0) begin
        first_credit_cycle = cycle;
      end
    end
    if (link_down && !io_link_rst_n && (io_rxreq_rd_credit || io_rxreq_wr_credit || io_rxrsp_credit ||
                                        io_rxdat_credit)) begin
      fail("I/O credit during the link reset");
    end
    if (link_down && io_rxreq_rd_credit && !abort_seen) fail("I/O credit before the abort");

    // retries and grants
    for (int p = 0; p < NP; p++) begin
      if (in_eg_retry_q[p].valid && eg_in_retry_taken[p]) begin
        int t;
        t = in_eg_retry_q[p].tag;
        retries++;
        if (tags[p][t].state != 2) fail($sformatf("retry for port %0d tag %0d in state %0d", p, t,
                                                  tags[p][t].state));
        tags[p][t].state = 3;
        if (grant_count[p] > 0) begin
          grant_count[p]--;
          lane_queue[lane_of(p, tags[p][t].op)].push_front('{tag: t, reserved: 1'b1});
        end else begin
          refusals[p].push_back(t);
        end
      end
      if (in_eg_credit_grant_q[p] && eg_in_credit_grant_taken[p]) begin
        granted_seen[p]++;
        pool_grant(p);
        if ($test$plusargs("pooltrace")) $display("cyc %0d grant port %0d", cycle, p);
        if (granted_seen[p] > assigned_count[p]) begin
          fail($sformatf("credit grant to port %0d with no tracker reserved (%0d grants, %0d reserved)",
                         p, granted_seen[p], assigned_count[p]));
        end
        if (refusals[p].size() > 0) begin
          int t;
          t = refusals[p].pop_front();
          lane_queue[lane_of(p, tags[p][t].op)].push_front('{tag: t, reserved: 1'b1});
        end else begin
          grant_count[p]++;
        end
      end
    end

    // pool: link drop, frees, then refusals and the pipeline slot
    if (drop_pending && cycle == drop_at) begin
      bridge_reset();
      pool_link_drop();
      drop_pending = 1'b0;
    end
    for (int t = 0; t < NT; t++) if (tk_all_free[t]) pool_free(t);
    for (int p = 0; p < NP; p++) begin
      // a refusal is made in the cycle before its retry is valid
    end

    // acknowledges
    if (in_tk_ack.valid) begin
      int  t;
      bit  hit;
      t   = flat_of(in_tk_ack.id);
      hit = 1'b0;
      for (int p = 0; p < NP && !hit; p++) begin
        if (ack_flight[p].size() > 0 && tags[p][ack_flight[p][0].tag].ack_tracker == t) begin
          ack_t a;
          a = ack_flight[p].pop_front();
          tags[p][a.tag].ack_pending = 1'b0;
          tags[p][a.tag].ack_cycle   = cycle;
          hit = 1'b1;
        end
      end
      if (!hit) fail($sformatf("acknowledge for tracker %0d that no requester sent", t));
      if (trk[t].phase != 5) begin
        fail($sformatf("acknowledge for tracker %0d in phase %0d", t, trk[t].phase));
      end else begin
        ack_expected[t] = 1'b0;
        trk[t].phase    = 6;
        trk[t].timer    = $urandom_range(5);

        // a bridge write keeps its tracker until B, long after its tag is free again
        if (t >= HT && chance(40)) trk[t].timer = $urandom_range(60, 20);
      end
      acks_applied++;
    end

    // snoop responses
    for (int p = 0; p < C; p++) begin
      if (in_sn_response[p].valid) begin
        if (snoop_flight[p].size() == 0) fail($sformatf("snoop response on port %0d not sent", p));
        else if (mkc_hn_id_t'(in_sn_response[p].id) != snoop_flight[p].pop_front()) begin
          fail($sformatf("snoop response of port %0d names the wrong tracker", p));
        end
      end
    end

    // dropped snoop lines end at their last flit, and the snoop unit then clears its mark
    for (int p = 0; p < C; p++) begin
      if (in_sn_dropped[p]) begin
        int t;
        t = flat_of(in_sn_dropped_id[p]);
        if (drop_expect[p].size() == 0 || drop_expect[p][0] != t) begin
          fail($sformatf("port %0d dropped snoop data for tracker %0d that it did not send", p, t));
        end else begin
          void'(drop_expect[p].pop_front());
          drop_clear[p].push_back(t);
          drops_seen++;
        end
      end
    end

    // snoop data writes go to the tracker's own line, or to the old line of a bridge write
    // the snoop unit drops an expectation only after the line is written
    for (int t = 0; t < NT; t++) begin
      if (snoop_busy[t] && snoop_clear_at[t] != 0 && cycle >= snoop_clear_at[t]) begin
        snoop_busy[t]           = 1'b0;
        snoop_clear_at[t]       = 0;
        sn_in_expect_q[t].valid = 1'b0;
      end
    end

    if (in_dt_write.valid && dt_in_write_ready && in_dt_write.source == DATA_SRC_SNOOP) begin
      int t;
      int port;
      t    = flat_of(in_dt_write.id);
      port = -1;
      for (int p = 0; p < C; p++) begin
        if (port < 0 && snoop_expect[p].size() > 0 && snoop_expect[p][0].tracker == t) port = p;
      end
      if (port < 0) begin
        fail($sformatf("snoop data write for tracker %0d that no agent sent", t));
      end else begin
        write_t w;
        w = snoop_expect[port].pop_front();
        if (w.beat != int'(in_dt_write.beat) || w.last != in_dt_write.last ||
            w.data != in_dt_write_data || w.poison != in_dt_write_poison ||
            in_dt_write_mask != '1) begin
          fail($sformatf("snoop data write for tracker %0d beat %0d differs from port %0d's", t,
                         in_dt_write.beat, port));
        end
        if (in_dt_write.line != ((t < HT) ? DBUF_OWN : DBUF_OLD)) begin
          fail($sformatf("snoop data for tracker %0d written to the wrong line", t));
        end
        line_poison[port] |= (|w.poison);
        if (w.last) begin
          line_poison[port] = 1'b0;
          snoop_clear_at[t] = cycle + 2;
        end
      end
      snoop_written++;
    end else if (in_dt_write.valid && dt_in_write_ready) begin
      int t;
      int port;
      bit found;
      t     = flat_of(in_dt_write.id);
      found = 1'b0;
      port  = trk[t].port;
      if (trk[t].phase != 3 || write_expect[port].size() == 0) begin
        fail($sformatf("data write for tracker %0d not expecting data", t));
      end else begin
        write_t w;
        w = write_expect[port].pop_front();
        if (w.tracker != t || w.beat != int'(in_dt_write.beat) || w.last != in_dt_write.last ||
            w.data != in_dt_write_data || w.poison != in_dt_write_poison) begin
          fail($sformatf("data write for tracker %0d beat %0d, expected tracker %0d beat %0d", t,
                         in_dt_write.beat, w.tracker, w.beat));
        end
        if (in_dt_write.line != DBUF_OWN ||
            in_dt_write.source != ((port == IO) ? DATA_SRC_IO_WRITE : DATA_SRC_WRITE_BACK)) begin
          fail("data write with the wrong line or source");
        end
        line_poison[port] |= (|w.poison);
        if (w.last) begin
          line_poison[port] = 1'b0;
          data_expected[t] = 1'b0;
          trk[t].phase     = 4;
          trk[t].timer     = $urandom_range(4);
        end
      end
      flits_written++;
    end

    // errors: a channel bit for every unexpected message, and the record of the first
    if (in_rg_err[0].valid != (in_rg_unexpected_q != '0)) begin
      fail("error record without its channels, or channels without a record");
    end
    begin
      int first;
      first = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        int p;
        if (!in_rg_unexpected_q[c]) continue;
        p = (c < LANES) ? ((c >= C) ? IO : c) : (c < LANES + NP) ? c - LANES : c - LANES - NP;
        seen_errors[p]++;
        if (bad_at[c].size() == 0) begin
          fail($sformatf("unexpected message reported on channel %0d with none sent there", c));
        end else begin
          int unsigned latency;
          latency = cycle - bad_at[c].pop_front();
          if (latency > latency_max) latency_max = latency;
          if (latency > REPORT_BOUND) begin
            fail($sformatf("unexpected message on channel %0d reported %0d cycles after it was sent",
                           c, latency));
          end
        end
        if (seen_errors[p] > expected_errors[p]) begin
          fail($sformatf("protocol error on port %0d channel %0d that the bench did not inject",
                         p, c));
        end
        if (c < LANES) begin
          int found;
          found = -1;
          foreach (bad_requests[p][i]) begin
            if (found < 0 && bad_requests[p][i].lane == c) found = i;
          end
          if (found < 0) begin
            fail($sformatf("request error on lane %0d that the bench did not send", c));
          end else begin
            if (first < 0 && (!in_rg_err[0].line_valid ||
                              bad_requests[p][found].tag != int'(in_rg_err[0].tag) ||
                              bad_requests[p][found].line != in_rg_err[0].line_addr)) begin
              fail($sformatf("request error record on lane %0d names tag %0d line 0x%0h", c,
                             in_rg_err[0].tag, in_rg_err[0].line_addr));
            end
            bad_logged[c]++;
            bad_requests[p].delete(found);
          end
        end
        if (first < 0) begin
          first = c;
          if (in_rg_err[0].kind != ERR_PROTOCOL ||
              ((in_rg_err[0].port == IO_PORT) ? IO : int'(in_rg_err[0].port)) != p) begin
            fail($sformatf("error record %p is not that of channel %0d", in_rg_err[0], c));
          end
        end
      end
    end
    if (in_rg_err[1].valid != (in_rg_poisoned_q != '0)) begin
      fail("poison record without its ports, or ports without a record");
    end
    if (in_rg_err[1].valid && in_rg_err[1].kind != EVT_DATA_POISON) begin
      fail("poison event of the wrong type");
    end
    for (int p = 0; p < NP; p++) begin
      if (!in_rg_poisoned_q[p]) continue;
      poison_seen++;
      if (poison_at[p].size() == 0) begin
        fail($sformatf("poison event on port %0d with no poisoned line sent", p));
      end else begin
        int unsigned latency;
        latency = cycle - poison_at[p].pop_front();
        if (latency > latency_max) latency_max = latency;
        if (latency > REPORT_BOUND) begin
          fail($sformatf("poison event on port %0d %0d cycles after the line was sent", p, latency));
        end
      end
    end

    // pool events at the pick: a refusal, or a tracker taken for the pipeline slot
    if (u_dut.u_request.pick_refuse || u_dut.u_request.pick_slot) begin
      int  p;
      int  t;
      int  lane;
      bit  write;
      p     = u_dut.u_request.pick_port;
      lane  = u_dut.u_request.pick_lane;
      t     = u_dut.u_request.head_q[lane].tag;
      write = (lane == WR_LANE);
      if (u_dut.u_request.pick_refuse) begin
        pool_refuse(p, t, write);
        if (p == IO) io_refused[write]++;
      end else if (u_dut.u_request.head_q[lane].reserved) begin
        pool_resend(p, t, write, u_dut.u_request.pick_flat);
        resent++;
        if (p == IO) io_resent[write]++;
      end else begin
        pool_accept(p, write, u_dut.u_request.pick_flat);
        accepted++;
        if (p == IO) io_accepted[write]++;
      end
    end

    // pipeline slot
    if (in_pl_request_q.valid && pl_in_ready_q) begin
      int port;
      int t;
      int tag;
      port = (in_pl_request_q.port == IO_PORT) ? IO : int'(in_pl_request_q.port);
      t    = flat_of(in_pl_request_q.id);
      tag  = in_pl_request_q.tag;
      if ($test$plusargs("pooltrace")) $display("cyc %0d slot port %0d tag %0d on %0d", cycle, port, tag, t);
      if (port == IO && link_down) begin
        tracker_start(t, port, tag, in_pl_request_q.op);
        trk[t].abandoned = 1'b1;
      end else if (port >= NP || (tags[port][tag].state != 2 && tags[port][tag].state != 3)) begin
        fail($sformatf("request of port %0d tag %0d reached the pipeline unexpected", port, tag));
      end else begin
        bit write;
        write = lane_of(port, tags[port][tag].op) == WR_LANE;
        if (in_pl_request_q.op != tags[port][tag].op ||
            in_pl_request_q.line_addr != tags[port][tag].line) begin
          fail($sformatf("request of port %0d tag %0d changed on its way", port, tag));
        end
        if (tags[port][tag].ack_pending) fail($sformatf("port %0d tag %0d served before its acknowledge",
                                                        port, tag));
        waits_checked++;
        if (write != (in_pl_request_q.id.kind == HN_KIND_IO_WRITE)) fail("request in the wrong pool");
        if (port == IO && write && tags[port][tag].ack_cycle != 0) io_write_reuse++;
        tags[port][tag].state   = 4;
        tags[port][tag].tracker = t;
        tracker_start(t, port, tag, in_pl_request_q.op);
      end
    end
  endtask

  `include "tb_home_ingress_link.svh"

  // PER CYCLE
  bit started;
  int unsigned init_at;

  task automatic tick();
    // the snoop unit clears a drop mark at the edge that takes the last flit
    for (int p = 0; p < C; p++) begin
      while (drop_clear[p].size() != 0) begin
        int t;
        t = drop_clear[p].pop_front();
        drop_busy[t]       = 1'b0;
        snoop_busy[t]      = 1'b0;
        sn_in_drop_q[t][p] = 1'b0;
      end
    end

    // bench inputs for this cycle
    pl_in_ready_q = (rst_n && pl_in_init_done_q) ? chance(ready_percent) : 1'b0;
    dt_in_write_ready = chance(80);
    for (int p = 0; p < NP; p++) begin
      bit io_ok;
      io_ok = (p != IO) || (!link_down && io_link_rst_n);
      eg_in_retry_taken[p]        = io_ok && chance(take_percent);
      eg_in_credit_grant_taken[p] = io_ok && chance(take_percent);
    end
    for (int t = 0; t < NT; t++) free_now[t] = 1'b0;
    for (int t = 0; t < NT; t++) tracker_step(t);
    for (int t = 0; t < NT; t++) begin
      tk_all_free[t]           = free_now[t];
      tk_in_answered_q[t]      = answered[t];
      tk_in_data_expected_q[t] = data_expected[t];
      tk_in_ack_expected_q[t]  = ack_expected[t];
    end
    begin
      bit clean;
      clean = 1'b1;
      for (int t = 0; t < NT; t++) if (trk[t].phase != 0 && trk[t].port == IO) clean = 1'b0;
      tk_in_link_clean = clean;
    end
    drive();
  endtask

  // LINK RESET
  task automatic link_reset_events();
    if (in_tk_link_abort && !abort_seen) begin
      abort_seen = 1'b1;
      if ($test$plusargs("pooltrace")) $display("cyc %0d link abort", cycle);
      for (int p = 0; p < 1; p++) begin
        if (ack_flight[IO].size() > 0) fail("link abort before every acknowledge was applied");
      end
      for (int t = 0; t < NT; t++) if (trk[t].phase != 0 && trk[t].port == IO) trk[t].abandoned = 1;
    end
    if (in_tk_link_abort) begin
      for (int t = 0; t < NT; t++) if (trk[t].phase != 0 && trk[t].port == IO) trk[t].abandoned = 1;
    end
  endtask

  `include "tb_home_ingress_tag_reuse.svh"

  initial begin
    int unsigned seed;
    int unsigned next_link;
    int unsigned next_main;
    int unsigned last_accept_total;
    int unsigned first_access_at;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($test$plusargs("tag_reuse")) begin
      tag_reuse_test();
      $finish;
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("take=%d", take_percent)) take_percent = 70;
    io_opcode_errors = $test$plusargs("io_opcode");
    burst_mode = $test$plusargs("burst");
    burst_window = 1'b0;
    latency_max = 0;
    strays_sent = 0;
    cycle = 0;
    errors = 0;
    for (int p = 0; p < NP; p++) begin
      expected_errors[p] = 0;
      seen_errors[p] = 0;
    end
    poison_expected = 0;
    poison_seen = 0;
    io_accepted = '{0, 0};
    io_refused = '{0, 0};
    io_resent = '{0, 0};
    io_granted = 0;
    io_write_reuse = 0;
    for (int l = 0; l < LANES; l++) begin
      bad_sent[l] = 0;
      bad_logged[l] = 0;
    end
    models_reset();
    traffic_on = 1'b0;
    link_down = 1'b0;
    abort_seen = 1'b0;
    drop_pending = 1'b0;
    first_credit_cycle = 0;
    rst_n = 1'b0;
    io_link_rst_n = 1'b1;
    pl_in_init_done_q = 1'b0;
    pl_in_ready_q = 1'b0;
    dt_in_write_ready = 1'b0;
    eg_in_retry_taken = '0;
    eg_in_credit_grant_taken = '0;
    tk_all_free = '0;
    tk_in_answered_q = '0;
    tk_in_data_expected_q = '0;
    tk_in_ack_expected_q = '0;
    tk_in_link_clean = 1'b1;
    for (int t = 0; t < NT; t++) begin
      sn_in_expect_q[t] = '0;
      sn_in_drop_q[t]   = '0;
      snoop_busy[t]     = 1'b0;
      drop_busy[t]      = 1'b0;
      snoop_clear_at[t] = 0;
    end
    drops_seen = 0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_at = 5 + $urandom_range(40);
    next_link = 2000 + $urandom_range(2000);
    next_main = run_cycles / 2 + $urandom_range(1000);
    first_access_at = init_at + 2;

    while (cycle < run_cycles + 3000) begin
      @(negedge clk);
      cycle++;

      // filter clear after reset
      if (init_at != 0 && cycle >= init_at) begin
        pl_in_init_done_q = 1'b1;
        traffic_on = (cycle < run_cycles);
        init_at = 0;
        for (int l = 0; l < LANES; l++) force_send[l] = 1'b0;
      end
      if (cycle >= run_cycles) traffic_on = 1'b0;

      // link reset in the middle of traffic
      if (traffic_on && cycle == next_link) begin
        io_link_rst_n = 1'b0;
        link_down = 1'b1;
        abort_seen = 1'b0;
        first_credit_cycle = 0;
        link_low_until = cycle + 1 + $urandom_range(30);
        drop_pending = 1'b1;
        drop_at = cycle + 1;
        link_resets++;
        if ($test$plusargs("pooltrace")) $display("cyc %0d link reset", cycle);
        next_link = cycle + 3000 + $urandom_range(3000);
      end else if (link_down && !io_link_rst_n && cycle >= link_low_until) begin
        io_link_rst_n = 1'b1;
      end

      // main reset in the middle of traffic
      if (traffic_on && cycle == next_main) begin
        rst_n = 1'b0;
        pl_in_init_done_q = 1'b0;
        traffic_on = 1'b0;
        main_resets++;
        models_reset();
        for (int p = 0; p < NP; p++) begin
          expected_errors[p] = 0;
          seen_errors[p] = 0;
        end
        poison_expected = 0;
        poison_seen = 0;
        link_down = 1'b0;
        io_link_rst_n = 1'b1;
        drive_idle();
        tk_all_free = '0;
        tk_in_answered_q = '1;   // stale flags from before the reset must not matter
        tk_in_data_expected_q = '0;
        tk_in_ack_expected_q = '0;
        repeat (2) @(negedge clk);
        cycle += 2;
        rst_n = 1'b1;
        init_at = cycle + 3 + $urandom_range(30);
        first_access_at = init_at + 2;
        for (int t = 0; t < NT; t++) answered[t] = 1'b1;
        continue;
      end

      // runs of unexpected messages on every channel for eight cycles
      burst_window = burst_mode && traffic_on && (cycle % 400) < 8;

      tick();
      #1;
      link_reset_events();
      observe();
      link_return_check();
      if (link_down && io_link_rst_n && abort_seen && first_credit_cycle != 0 &&
          lane_credits[WR_LANE] > 0 && lane_credits[RD_LANE] > 0) begin
        link_down = 1'b0;
        if ($test$plusargs("pooltrace")) $display("cyc %0d link up", cycle);
      end
    end

    // every transaction finished and every injected error seen
    for (int p = 0; p < NP; p++) begin
      for (int t = 0; t < 256; t++) begin
        if (tags[p][t].state != 0) begin
          int k;
          k = tags[p][t].tracker;
          fail($sformatf("port %0d tag %0d op %0d left in state %0d, tracker %0d phase %0d flags %0d%0d%0d",
                         p, t, tags[p][t].op, tags[p][t].state, k, (k >= 0) ? trk[k].phase : -1,
                         (k >= 0) ? answered[k] : 0, (k >= 0) ? data_expected[k] : 0,
                         (k >= 0) ? ack_expected[k] : 0));
        end
      end
      if (seen_errors[p] != expected_errors[p]) begin
        fail($sformatf("port %0d protocol errors %0d, injected %0d", p, seen_errors[p],
                       expected_errors[p]));
      end
    end
    if (poison_seen != poison_expected) begin
      fail($sformatf("poison events %0d, expected %0d", poison_seen, poison_expected));
    end
    // At the smallest pools nearly every new home-pool request finds an older refusal
    // waiting and is refused, so the floors count resends with new requests.
    if (accepted + resent < 100) fail($sformatf("only %0d requests served", accepted + resent));

    // the I/O port in every run
    if (io_accepted[0] + io_resent[0] < 20 || io_accepted[1] + io_resent[1] < 20) begin
      fail($sformatf("I/O port served %0d reads and %0d writes", io_accepted[0] + io_resent[0],
                     io_accepted[1] + io_resent[1]));
    end
    if (io_write_reuse == 0) fail("no I/O write tag was used again after its acknowledge");
    if (HT + WT <= 16 && (io_refused[0] == 0 || io_refused[1] == 0 || io_granted == 0)) begin
      fail($sformatf("I/O port refused %0d reads and %0d writes, %0d granted at the small pools",
                     io_refused[0], io_refused[1], io_granted));
    end
    if (io_opcode_errors && (bad_logged[RD_LANE] == 0 || bad_logged[WR_LANE] == 0)) begin
      fail($sformatf("undefined opcodes logged %0d on the read lane and %0d on the write lane",
                     bad_logged[RD_LANE], bad_logged[WR_LANE]));
    end
    for (int p = 0; p < NP; p++) begin
      if (bad_requests[p].size() != 0) begin
        fail($sformatf("port %0d: %0d undefined opcodes never logged", p, bad_requests[p].size()));
      end
    end
    if (snoop_written == 0) fail("no snoop data written");
    for (int c = 0; c < CHANNELS; c++) begin
      if (bad_at[c].size() != 0) begin
        fail($sformatf("channel %0d: %0d unexpected messages never reported", c, bad_at[c].size()));
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (poison_at[p].size() != 0) begin
        fail($sformatf("port %0d: %0d poisoned lines never reported", p, poison_at[p].size()));
      end
    end
    if (burst_mode && strays_sent == 0) fail("no stray data flit sent in the bursts");
    if (drops_seen == 0) fail("no snoop data dropped");
    for (int p = 0; p < C; p++) begin
      if (drop_expect[p].size() != 0) begin
        fail($sformatf("port %0d: %0d dropped snoop lines never ended", p, drop_expect[p].size()));
      end
    end
    $display("RESULT accepted %0d resent %0d retries %0d acknowledges %0d flits %0d snoop flits %0d dropped lines %0d",
             accepted, resent, retries, acks_applied, flits_written, snoop_written, drops_seen);
    link_return_report();
    $display("RESULT link resets %0d main resets %0d poison events %0d", link_resets, main_resets,
             poison_seen);
    $display("RESULT stray flits %0d, longest event delay %0d cycles", strays_sent, latency_max);
    $display("RESULT I/O reads accepted %0d refused %0d resent %0d, writes accepted %0d refused %0d resent %0d, grants %0d, tags reused %0d, undefined opcodes %0d/%0d logged %0d/%0d",
             io_accepted[0], io_refused[0], io_resent[0], io_accepted[1], io_refused[1],
             io_resent[1], io_granted,
             io_write_reuse, bad_sent[RD_LANE], bad_sent[WR_LANE], bad_logged[RD_LANE],
             bad_logged[WR_LANE]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
