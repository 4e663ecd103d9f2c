// Snoop unit test against a cycle model of the snoop rules, with agents, egress and buffer stand-ins.
module tb_home_snoop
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

  localparam int NP = NUM_CPU_PORTS;
  localparam int NT = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int ROWS = LINE_BITS / DATA_WIDTH;
  localparam int CYCLES = 40000;
  localparam int DONE_BOUND = NT + 4;  // a ready tracker waits at most one pick round

  // DUT SIGNALS
  logic                   clk;
  logic                   rst_n;
  mkc_hn_snoop_request_t  pl_sn_snoop;
  logic                   sn_pl_ready_q;
  mkc_hn_snoop_response_t in_sn_response [NP];
  mkc_hn_snoop_expect_t   sn_in_expect_q [NT];
  mkc_hn_presence_t       sn_in_drop_q [NT];
  logic [NP-1:0]          in_sn_dropped;
  mkc_hn_tracker_t        in_sn_dropped_id [NP];
  mkc_hn_dbuf_written_t   dt_all_written;
  mkc_hn_snoop_done_t     sn_tk_done;
  mkc_hn_presence_t       sn_tk_pending_q [NT];
  mkc_hn_snoop_message_t  sn_eg_snoop_q [NP];
  logic [NP-1:0]          eg_sn_snoop_taken;
  mkc_hn_err_event_t      sn_rg_err [SN_ERR_PORTS];

  mkc_hn_snoop #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .pl_sn_snoop       (pl_sn_snoop),
    .sn_pl_ready_q     (sn_pl_ready_q),
    .in_sn_response    (in_sn_response),
    .sn_in_expect_q    (sn_in_expect_q),
    .sn_in_drop_q      (sn_in_drop_q),
    .in_sn_dropped     (in_sn_dropped),
    .in_sn_dropped_id  (in_sn_dropped_id),
    .dt_all_written    (dt_all_written),
    .sn_tk_done        (sn_tk_done),
    .sn_tk_pending_q   (sn_tk_pending_q),
    .sn_eg_snoop_q     (sn_eg_snoop_q),
    .eg_sn_snoop_taken (eg_sn_snoop_taken),
    .sn_rg_err         (sn_rg_err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL STATE
  // Written from the snoop rules of the home specification and design notes.
  typedef struct {
    bit             active;      // snoops sent, done not yet seen
    mkc_chi_rxreq_e kind;
    bit             exclusive;
    bit [7:0]       waiting;     // response missing
    int             data_port;   // -1 when no snoop data is expected
    bit [7:0]       dropping;    // data announced by a non-owner, dropped by the ingress
    bit [7:0]       kept;
    bit             dirty;
    int             ready_cycle; // every response and its data in, -1 before
  } tracker_t;

  typedef struct {
    mkc_chi_rxreq_e  kind;
    mkc_hn_tracker_t id;
    mkc_line_addr_t  line;
  } message_t;

  typedef struct {
    int due;
    int tracker;
    int port;
    int row;
  } event_t;

  tracker_t   model [NT];
  message_t   queue [NP][$];
  event_t     responses [$];
  event_t     data_writes [$];
  event_t     drops [$];
  bit [NP-1:0] err_expected;
  int         cycle;
  int         errors;
  int         issued;
  int         done_seen;
  int         data_seen;
  int         drops_seen;
  int         protocol_expected;
  int         resets;
  bit         issue_on;

  function automatic mkc_hn_tracker_t identity(int flat);
    if (flat < HOME_TRACKERS) return '{kind: HN_KIND_HOME, index: mkc_hn_index_t'(flat)};
    if (flat < HOME_TRACKERS + IO_WRITE_TRACKERS) begin
      return '{kind: HN_KIND_IO_WRITE, index: mkc_hn_index_t'(flat - HOME_TRACKERS)};
    end
    return '{
        kind: HN_KIND_EVICT,
        index: mkc_hn_index_t'(flat - HOME_TRACKERS - IO_WRITE_TRACKERS)
    };
  endfunction

  // -1 for an identity outside every pool
  function automatic int flat_of(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < HOME_TRACKERS ? int'(id.index) : -1;
      HN_KIND_IO_WRITE: begin
        return int'(id.index) < IO_WRITE_TRACKERS ? HOME_TRACKERS + int'(id.index) : -1;
      end
      HN_KIND_EVICT: begin
        return int'(id.index) < EVICT_TRACKERS ?
            HOME_TRACKERS + IO_WRITE_TRACKERS + int'(id.index) : -1;
      end
      default:          return -1;
    endcase
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NT; t++) begin
      model[t] = '{default: 0, kind: CHI_SNP_SHARED, data_port: -1, ready_cycle: -1};
    end
    for (int p = 0; p < NP; p++) queue[p].delete();
    responses.delete();
    data_writes.delete();
    drops.delete();
    err_expected = '0;
  endfunction

  function automatic bit [7:0] pending_of(int t);
    bit [7:0] pending = model[t].waiting;
    if (model[t].data_port >= 0) pending[model[t].data_port] = 1'b1;
    return pending | model[t].dropping;
  endfunction

  // DRIVE
  // Inputs change at the falling edge and are applied to the model at the rising edge.
  task automatic drive();
    bit [NP-1:0] busy;
    pl_sn_snoop       = '0;
    eg_sn_snoop_taken = '0;
    dt_all_written    = '0;
    in_sn_dropped     = '0;
    for (int p = 0; p < NP; p++) begin
      in_sn_response[p]   = '0;
      in_sn_dropped_id[p] = '0;
    end

    // snoop request from the pipeline
    if (issue_on && sn_pl_ready_q && $urandom_range(99) < 40) begin
      int start = $urandom_range(NT - 1);
      for (int k = 0; k < NT; k++) begin
        int t = (start + k) % NT;
        if (!model[t].active) begin
          mkc_hn_presence_t targets;
          int               kind_draw = $urandom_range(2);
          targets = '0;
          if (kind_draw == 2 || $urandom_range(1)) begin
            targets[$urandom_range(NP - 1)] = 1'b1;
          end else begin
            while (targets == '0) targets = mkc_hn_presence_t'($urandom) & ((1 << NP) - 1);
          end
          pl_sn_snoop = '{
              valid: 1'b1,
              kind: mkc_chi_rxreq_e'(kind_draw),
              id: identity(t),
              targets: targets,
              exclusive: ($countones(targets) == 1) && (kind_draw == 2 || $urandom_range(1)),
              line_addr: {$urandom, $urandom}
          };
          break;
        end
      end
    end

    // egress takes heads under random backpressure
    for (int p = 0; p < NP; p++) begin
      eg_sn_snoop_taken[p] = (queue[p].size() != 0) && ($urandom_range(99) < 60);
    end

    // agents answer, one response per port per cycle
    busy = '0;
    for (int i = 0; i < responses.size(); ) begin
      int p = responses[i].port;
      int t = responses[i].tracker;
      if (responses[i].due <= cycle && !busy[p]) begin
        bit shared;
        bit data;
        busy[p] = 1'b1;
        case (model[t].kind)
          CHI_SNP_SHARED: shared = 1'($urandom_range(1));
          CHI_SNP_UNIQUE: shared = ($urandom_range(99) < 4);
          default:        shared = 1'($urandom_range(1));
        endcase
        data = model[t].exclusive ? 1'($urandom_range(1)) : ($urandom_range(99) < 4);
        in_sn_response[p] = '{valid: 1'b1, id: identity(t), shared: shared, data: data};
        responses.delete(i);
      end else begin
        i++;
      end
    end

    // stray responses: unknown trackers, no snoop outstanding, repeats
    for (int p = 0; p < NP; p++) begin
      if (!busy[p] && $urandom_range(999) < 8) begin
        mkc_hn_tracker_t id;
        id = mkc_hn_tracker_t'($urandom);
        if ($urandom_range(1)) id = identity($urandom_range(NT - 1));
        in_sn_response[p] = '{valid: 1'b1, id: id, shared: $urandom_range(1), data: 1'b0};
      end
    end

    // last dropped flits from the ingress, and strays naming trackers that drop nothing
    for (int i = 0; i < drops.size(); ) begin
      int p = drops[i].port;
      if (drops[i].due <= cycle && !in_sn_dropped[p]) begin
        in_sn_dropped[p]    = 1'b1;
        in_sn_dropped_id[p] = identity(drops[i].tracker);
        drops.delete(i);
      end else begin
        i++;
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (!in_sn_dropped[p] && $urandom_range(99) < 2) begin
        int t = $urandom_range(NT - 1);
        if (!model[t].dropping[p]) begin
          in_sn_dropped[p]    = 1'b1;
          in_sn_dropped_id[p] = identity(t);
        end
      end
    end

    // data buffer writes: snoop data once expected, other sources as noise
    foreach (data_writes[i]) begin
      int t = data_writes[i].tracker;
      if (data_writes[i].due <= cycle && model[t].data_port == data_writes[i].port) begin
        int row = data_writes[i].row;
        dt_all_written = '{
            valid: 1'b1,
            id: identity(t),
            line: (identity(t).kind == HN_KIND_IO_WRITE) ? DBUF_OLD : DBUF_OWN,
            last: (row == ROWS - 1),
            source: DATA_SRC_SNOOP,
            poison: $urandom_range(1)
        };
        if (row == ROWS - 1) begin
          data_writes.delete(i);
        end else begin
          data_writes[i].row++;
          data_writes[i].due = cycle + $urandom_range(3);
        end
        break;
      end
    end
    if (!dt_all_written.valid && $urandom_range(99) < 30) begin
      dt_all_written = '{
          valid: 1'b1,
          id: identity($urandom_range(NT - 1)),
          line: DBUF_OWN,
          last: 1'b1,
          source: mkc_hn_data_source_e'($urandom_range(1) ? DATA_SRC_MEMORY : DATA_SRC_WRITE_BACK),
          poison: 1'b0
      };
    end
  endtask

  // MODEL STEP
  task automatic step();
    err_expected = '0;

    // done from the unit, checked before this edge's events
    if (sn_tk_done.valid) begin
      int t = flat_of(sn_tk_done.id);
      if (t < 0 || !model[t].active) begin
        fail($sformatf("done for tracker %0h with no snoop open", sn_tk_done.id));
      end else if (model[t].ready_cycle < 0 || model[t].ready_cycle >= cycle) begin
        fail($sformatf("done for tracker %0d before its responses and data", t));
      end else begin
        if (sn_tk_done.dirty != model[t].dirty) begin
          fail($sformatf("tracker %0d done with dirty %0b, expected %0b", t, sn_tk_done.dirty,
                         model[t].dirty));
        end
        if (sn_tk_done.kept != mkc_hn_presence_t'(model[t].kept)) begin
          fail($sformatf("tracker %0d done with kept %0h, expected %0h", t, sn_tk_done.kept,
                         model[t].kept));
        end
        model[t].active = 1'b0;
        done_seen++;
      end
    end

    // egress takes
    for (int p = 0; p < NP; p++) begin
      if (eg_sn_snoop_taken[p]) begin
        message_t message = queue[p].pop_front();
        responses.push_back('{
            due: cycle + 1 + $urandom_range(25),
            tracker: flat_of(message.id),
            port: p,
            row: 0
        });
      end
    end

    // responses, by the rules of the specification
    for (int p = 0; p < NP; p++) begin
      mkc_hn_snoop_response_t response = in_sn_response[p];
      int t;
      if (!response.valid) continue;
      t = flat_of(response.id);
      if (t < 0 || !model[t].active || !model[t].waiting[p]) begin
        err_expected[p] = 1'b1;
        continue;
      end
      model[t].waiting[p] = 1'b0;
      if (model[t].kind == CHI_SNP_UNIQUE && response.shared) err_expected[p] = 1'b1;
      if (response.data && !model[t].exclusive) err_expected[p] = 1'b1;
      case (model[t].kind)
        CHI_SNP_SHARED: model[t].kept[p] = response.shared;
        CHI_SNP_ONCE:   model[t].kept[p] = 1'b1;
        default:        model[t].kept[p] = 1'b0;
      endcase
      if (response.data && model[t].exclusive) begin
        model[t].data_port = p;
        data_writes.push_back('{due: cycle + 1 + $urandom_range(6), tracker: t, port: p, row: 0});
      end
      if (response.data && !model[t].exclusive) begin
        model[t].dropping[p] = 1'b1;
        drops.push_back('{due: cycle + 1 + $urandom_range(8), tracker: t, port: p, row: 0});
      end
    end

    // last dropped flits end the wait for the agent, strays change nothing
    for (int p = 0; p < NP; p++) begin
      if (in_sn_dropped[p]) begin
        int t = flat_of(in_sn_dropped_id[p]);
        if (t >= 0 && model[t].dropping[p]) begin
          model[t].dropping[p] = 1'b0;
          drops_seen++;
        end
      end
    end

    // snoop data written
    if (dt_all_written.valid && dt_all_written.source == DATA_SRC_SNOOP && dt_all_written.last) begin
      int t = flat_of(dt_all_written.id);
      model[t].data_port = -1;
      model[t].dirty = 1'b1;
      data_seen++;
    end

    // new snoop
    if (pl_sn_snoop.valid) begin
      int t = flat_of(pl_sn_snoop.id);
      model[t] = '{
          active: 1'b1,
          kind: pl_sn_snoop.kind,
          exclusive: pl_sn_snoop.exclusive,
          waiting: 8'(pl_sn_snoop.targets),
          data_port: -1,
          dropping: '0,
          kept: '0,
          dirty: 1'b0,
          ready_cycle: -1
      };
      for (int p = 0; p < NP; p++) begin
        if (pl_sn_snoop.targets[p]) begin
          queue[p].push_back('{kind: pl_sn_snoop.kind, id: pl_sn_snoop.id,
                               line: pl_sn_snoop.line_addr});
        end
      end
      issued++;
    end

    for (int t = 0; t < NT; t++) begin
      if (model[t].active && pending_of(t) == 0 && model[t].ready_cycle < 0) begin
        model[t].ready_cycle = cycle;
      end
      if (model[t].active && model[t].ready_cycle >= 0 &&
          cycle - model[t].ready_cycle > DONE_BOUND) begin
        fail($sformatf("tracker %0d ready since cycle %0d without done", t,
                       model[t].ready_cycle));
        model[t].ready_cycle = cycle;
      end
    end
    protocol_expected += $countones(err_expected);
  endtask

  // CHECK
  // Outputs after an edge against the model state after the same edge.
  bit [NP-1:0] err_due;

  task automatic check();
    bit ready = 1'b1;
    for (int p = 0; p < NP; p++) begin
      if (queue[p].size() >= SNOOP_QUEUE_DEPTH) ready = 1'b0;
      if ((queue[p].size() != 0) != sn_eg_snoop_q[p].valid) begin
        fail($sformatf("port %0d head valid %0b, model holds %0d snoops", p,
                       sn_eg_snoop_q[p].valid, queue[p].size()));
      end else if (queue[p].size() != 0) begin
        message_t front = queue[p][0];
        if (sn_eg_snoop_q[p].kind != front.kind || sn_eg_snoop_q[p].id != front.id ||
            sn_eg_snoop_q[p].line_addr != front.line) begin
          fail($sformatf("port %0d head %p, expected %p", p, sn_eg_snoop_q[p], front));
        end
      end
    end
    if (sn_pl_ready_q != ready) fail($sformatf("sn_pl_ready_q %0b, expected %0b", sn_pl_ready_q,
                                               ready));
    for (int t = 0; t < NT; t++) begin
      mkc_hn_presence_t pending = mkc_hn_presence_t'(pending_of(t));
      if (sn_tk_pending_q[t] != pending) begin
        fail($sformatf("tracker %0d pending %0h, expected %0h", t, sn_tk_pending_q[t], pending));
      end
      if (sn_in_expect_q[t].valid != (model[t].data_port >= 0) ||
          (model[t].data_port >= 0 &&
           sn_in_expect_q[t].port != mkc_hn_port_t'(model[t].data_port))) begin
        fail($sformatf("tracker %0d expect %p, model port %0d", t, sn_in_expect_q[t],
                       model[t].data_port));
      end
      if (sn_in_drop_q[t] != mkc_hn_presence_t'(model[t].dropping)) begin
        fail($sformatf("tracker %0d drops data of %0h, expected %0h", t, sn_in_drop_q[t],
                       model[t].dropping));
      end
    end
    for (int e = 0; e < SN_ERR_PORTS; e++) begin
      bit expected = (e < NP) && err_due[e];
      if (sn_rg_err[e].valid != expected) begin
        fail($sformatf("error event on port %0d %0b, expected %0b", e, sn_rg_err[e].valid,
                       expected));
      end else if (expected && (sn_rg_err[e].kind != ERR_PROTOCOL ||
                                sn_rg_err[e].port != mkc_hn_port_t'(e) ||
                                sn_rg_err[e].from_tracker || sn_rg_err[e].line_valid)) begin
        fail($sformatf("error event on port %0d malformed: %p", e, sn_rg_err[e]));
      end
    end
  endtask

  // RESET
  task automatic reset_for(int cycles);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    for (int t = 0; t < NT; t++) begin
      if (sn_tk_pending_q[t] != '0 || sn_in_expect_q[t].valid || sn_in_drop_q[t] != '0) begin
        fail($sformatf("tracker %0d not cleared by reset", t));
      end
    end
    if (sn_tk_done.valid) fail("done during reset");
    rst_n = 1'b1;
    resets++;
  endtask

  // MAIN
  initial begin
    int seed;
    int reset_at;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    pl_sn_snoop = '0;
    eg_sn_snoop_taken = '0;
    dt_all_written = '0;
    in_sn_dropped = '0;
    for (int p = 0; p < NP; p++) begin
      in_sn_response[p]   = '0;
      in_sn_dropped_id[p] = '0;
    end
    cycle = 0;
    errors = 0;
    issue_on = 1'b1;
    err_due = '0;
    reset_at = CYCLES / 3 + $urandom_range(CYCLES / 3);
    @(negedge clk);
    reset_for(3);

    while (cycle < CYCLES) begin
      drive();
      @(posedge clk);
      step();
      err_due = err_expected;
      cycle++;
      @(negedge clk);
      check();
      if (cycle == reset_at) begin
        // reset in the middle of traffic, then straight back to work
        reset_for(2 + $urandom_range(3));
        err_due = '0;
      end
      if (cycle == CYCLES - 2000) issue_on = 1'b0;
    end

    for (int t = 0; t < NT; t++) begin
      if (model[t].active) fail($sformatf("tracker %0d still open at the end", t));
    end
    $display("RESULT snoops %0d, done %0d, snoop data lines %0d, dropped lines %0d, protocol errors %0d, resets %0d",
             issued, done_seen, data_seen, drops_seen, protocol_expected, resets);
    if (issued < 1000 || data_seen < 100 || drops_seen < 20 || protocol_expected < 20) begin
      fail("too little traffic to judge");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
