// Egress test with tracker, snoop queue, ingress, data buffer and agent stand-ins.
module tb_home_egress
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

  localparam int NC = NUM_CPU_PORTS;
  localparam int NP = NUM_CPU_PORTS + 1;
  localparam int IO = NUM_CPU_PORTS;
  localparam int NT = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int ROWS = LINE_BITS / DATA_WIDTH;
  localparam int CYCLES = 30000;
  localparam int DATA_BOUND = 64;  // buffer flit from its pick to the port, under load

  typedef logic [DATA_WIDTH-1:0] row_t;
  typedef logic [POISON_W-1:0] poison_t;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  io_link_rst_n;
  logic                  in_all_link_down;
  logic [SLICE_W-1:0]    slice_id;
  logic                  io_txreq_valid;
  mkc_fab_rxreq_t        io_txreq;
  logic                  io_txreq_credit;
  logic                  io_txrsp_valid;
  mkc_fab_rxrsp_t        io_txrsp;
  logic                  io_txrsp_credit;
  logic                  io_txdat_valid;
  mkc_fab_rdat_t         io_txdat;
  row_t                  io_txdat_data;
  poison_t               io_txdat_poison;
  logic                  io_txdat_credit;
  logic [NC-1:0]         cpu_txreq_valid;
  mkc_chi_rxreq_t        cpu_txreq [NC];
  logic [NC-1:0]         cpu_txreq_credit;
  logic [NC-1:0]         cpu_txrsp_valid;
  mkc_chi_rxrsp_t        cpu_txrsp [NC];
  logic [NC-1:0]         cpu_txrsp_credit;
  logic [NC-1:0]         cpu_txdat_valid;
  mkc_chi_rdat_t         cpu_txdat [NC];
  row_t                  cpu_txdat_data [NC];
  poison_t               cpu_txdat_poison [NC];
  logic [NC-1:0]         cpu_txdat_credit;
  mkc_hn_tx_want_t       tk_all_want_q [NT];
  logic [NT-1:0]         eg_tk_grant_sent;
  logic [NT-1:0]         eg_tk_completion_sent;
  logic [NT-1:0]         eg_tk_data_sent;
  mkc_hn_snoop_message_t sn_eg_snoop_q [NC];
  logic [NC-1:0]         eg_sn_snoop_taken;
  mkc_hn_retry_t         in_eg_retry_q [NP];
  logic [NP-1:0]         eg_in_retry_taken;
  logic [NP-1:0]         in_eg_credit_grant_q;
  logic [NP-1:0]         eg_in_credit_grant_taken;
  mkc_hn_dbuf_read_t     eg_dt_read;
  logic                  dt_eg_read_ready;
  mkc_hn_dbuf_response_t dt_eg_response_q;
  row_t                  dt_eg_data_q;
  poison_t               dt_eg_poison_q;
  mkc_hn_mem_beat_t      mem_all_r_q;
  row_t                  mem_all_r_data_q;
  poison_t               mem_all_r_poison_q;

  mkc_hn_egress #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .io_link_rst_n            (io_link_rst_n),
    .in_all_link_down         (in_all_link_down),
    .slice_id                 (slice_id),
    .io_txreq_valid           (io_txreq_valid),
    .io_txreq                 (io_txreq),
    .io_txreq_credit          (io_txreq_credit),
    .io_txrsp_valid           (io_txrsp_valid),
    .io_txrsp                 (io_txrsp),
    .io_txrsp_credit          (io_txrsp_credit),
    .io_txdat_valid           (io_txdat_valid),
    .io_txdat                 (io_txdat),
    .io_txdat_data            (io_txdat_data),
    .io_txdat_poison          (io_txdat_poison),
    .io_txdat_credit          (io_txdat_credit),
    .cpu_txreq_valid          (cpu_txreq_valid),
    .cpu_txreq                (cpu_txreq),
    .cpu_txreq_credit         (cpu_txreq_credit),
    .cpu_txrsp_valid          (cpu_txrsp_valid),
    .cpu_txrsp                (cpu_txrsp),
    .cpu_txrsp_credit         (cpu_txrsp_credit),
    .cpu_txdat_valid          (cpu_txdat_valid),
    .cpu_txdat                (cpu_txdat),
    .cpu_txdat_data           (cpu_txdat_data),
    .cpu_txdat_poison         (cpu_txdat_poison),
    .cpu_txdat_credit         (cpu_txdat_credit),
    .tk_all_want_q            (tk_all_want_q),
    .eg_tk_grant_sent         (eg_tk_grant_sent),
    .eg_tk_completion_sent    (eg_tk_completion_sent),
    .eg_tk_data_sent          (eg_tk_data_sent),
    .sn_eg_snoop_q            (sn_eg_snoop_q),
    .eg_sn_snoop_taken        (eg_sn_snoop_taken),
    .in_eg_retry_q            (in_eg_retry_q),
    .eg_in_retry_taken        (eg_in_retry_taken),
    .in_eg_credit_grant_q     (in_eg_credit_grant_q),
    .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
    .eg_dt_read               (eg_dt_read),
    .dt_eg_read_ready         (dt_eg_read_ready),
    .dt_eg_response_q         (dt_eg_response_q),
    .dt_eg_data_q             (dt_eg_data_q),
    .dt_eg_poison_q           (dt_eg_poison_q),
    .mem_all_r_q              (mem_all_r_q),
    .mem_all_r_data_q         (mem_all_r_data_q),
    .mem_all_r_poison_q       (mem_all_r_poison_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STAND-IN STATE
  typedef enum int {
    JOB_IDLE,
    JOB_GRANT,
    JOB_COMPLETION,
    JOB_DATA
  } job_e;

  typedef struct {
    job_e            kind;
    int              port;
    mkc_tag_t        tag;
    mkc_fab_status_e status [2];  // completion status, or per row
    mkc_chi_state_e  state;
    bit [1:0]        ready;        // rows in the buffer, not yet sent
    bit [1:0]        memory;       // rows still to come from memory
    bit [1:0]        written;      // rows the buffer holds
  } job_t;

  // A message expected at a port, with the cycle it must appear by.
  typedef struct {
    int              channel;      // 0 request, 1 response, 2 data
    int              kind;         // channel message kind
    mkc_hn_id_t      id;
    mkc_line_addr_t  line;
    mkc_tag_t        tag;
    mkc_fab_status_e status;
    mkc_chi_state_e  state;
    bit              beat;
    row_t            data;
    poison_t         poison;
    int              due;
  } message_t;

  typedef struct {
    int              due;
    mkc_hn_tracker_t id;
    bit              beat;
  } read_t;

  job_t                  job [NT];
  row_t                  buffer_data [NT][2];
  poison_t               buffer_poison [NT][2];
  mkc_hn_snoop_message_t snoops [NC][$];
  mkc_tag_t              retries [NP][$];
  int                    credit_grants [NP];
  message_t              expected [NP][$];
  read_t                 reads [$];
  read_t                 picked [$];              // buffer reads owed, in pick order
  int                    credits [NP][3];         // agent view: credits the home holds
  int                    to_hand [NP][3];         // initial credits still to hand out
  int                    returns [NP][3][$];      // due cycles of credit returns
  bit [NP-1:0][2:0]      credit_now;
  int                    cycle;
  int                    errors;
  int                    received [3];
  int                    bypassed;
  int                    nondata_flits;
  int                    link_resets;
  bit                    link_old;                // I/O jobs of before the link reset still want
  int                    abandon_at;              // cycle the old I/O jobs are dropped
  int                    up_at;                   // earliest cycle the link is up again
  bit                    traffic_on;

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

  function automatic int flat_of(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index);
      HN_KIND_IO_WRITE: return HOME_TRACKERS + int'(id.index);
      default:          return HOME_TRACKERS + IO_WRITE_TRACKERS + int'(id.index);
    endcase
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic mkc_hn_port_t port_number(int p);
    return (p == IO) ? IO_PORT : mkc_hn_port_t'(p);
  endfunction

  function automatic row_t random_row();
    row_t row;
    for (int w = 0; w < DATA_WIDTH / 32; w++) row[w*32+:32] = $urandom;
    return row;
  endfunction

  function automatic int first_row(bit [1:0] rows);
    return rows[0] ? 0 : 1;
  endfunction

  // A tracker is reused only after its buffer reads are answered, as the home's trackers are.
  function automatic bit read_owed(int t);
    foreach (picked[i]) if (flat_of(picked[i].id) == t) return 1'b1;
    foreach (reads[i]) if (flat_of(reads[i].id) == t) return 1'b1;
    return 1'b0;
  endfunction

  // Tag values in flight per port are kept distinct so that grants and completions match.
  function automatic bit tag_busy(int port, mkc_tag_t tag);
    for (int t = 0; t < NT; t++) begin
      if (job[t].kind != JOB_IDLE && job[t].port == port && job[t].tag == tag) return 1'b1;
    end
    foreach (expected[port][i]) begin
      if (expected[port][i].channel != 0 && expected[port][i].tag == tag) return 1'b1;
      if (expected[port][i].channel == 0 && expected[port][i].kind == CHI_DBGRANT &&
          expected[port][i].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic job_t idle_job(int port, mkc_tag_t tag);
    job_t idle;
    idle.kind = JOB_IDLE;
    idle.port = port;
    idle.tag = tag;
    idle.status = '{FAB_OK, FAB_OK};
    idle.state = CHI_STATE_S;
    idle.ready = '0;
    idle.memory = '0;
    idle.written = '0;
    return idle;
  endfunction

  function automatic void stand_in_reset(bit io_only);
    for (int t = 0; t < NT; t++) begin
      if (!io_only || job[t].port == IO) job[t] = idle_job(0, '0);
    end
    for (int p = 0; p < NP; p++) begin
      if (io_only && p != IO) continue;
      if (p < NC) snoops[p].delete();
      retries[p].delete();
      credit_grants[p] = 0;
      expected[p].delete();
      for (int c = 0; c < 3; c++) begin
        credits[p][c] = 0;
        to_hand[p][c] = (p == IO) ? 8 : 1 + $urandom_range(7);
        returns[p][c].delete();
      end
    end
    if (!io_only) reads.delete();
    if (!io_only) picked.delete();
  endfunction

  // WANTS
  // Each stand-in tracker presents its want the way a tracker's flop would.
  function automatic mkc_hn_tx_want_t want_of(int t);
    mkc_hn_tx_want_t want = '0;
    bit [1:0] pending;
    if (job[t].kind == JOB_IDLE) return want;
    want.port = port_number(job[t].port);
    want.tag  = job[t].tag;
    case (job[t].kind)
      JOB_GRANT: want.grant = 1'b1;
      JOB_COMPLETION: begin
        want.completion = 1'b1;
        want.completion_status = job[t].status[0];
      end
      default: begin
        pending = job[t].ready;
        want.data = pending != '0;
        want.data_beat = (pending != '0) ? 1'(first_row(pending)) : 1'b0;
        want.data_status = job[t].status[want.data_beat];
        want.data_state = (want.data_status == FAB_NONDATA_ERR) ? CHI_STATE_S : job[t].state;
        want.data_bypass = !want.data && job[t].memory != '0;
      end
    endcase
    return want;
  endfunction

  // DRIVE
  task automatic drive();
    for (int t = 0; t < NT; t++) tk_all_want_q[t] = want_of(t);
    for (int p = 0; p < NC; p++) begin
      sn_eg_snoop_q[p] = (snoops[p].size() != 0) ? snoops[p][0] : '0;
    end
    for (int p = 0; p < NP; p++) begin
      in_eg_retry_q[p] = (retries[p].size() != 0) ? '{valid: 1'b1, tag: retries[p][0]} : '0;
      in_eg_credit_grant_q[p] = credit_grants[p] != 0;
    end

    // credits handed out and returned, one per cycle per channel
    credit_now = '0;
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 3; c++) begin
        if (p == IO && !io_link_rst_n) continue;
        if (to_hand[p][c] != 0) begin
          credit_now[p][c] = 1'b1;
        end else if (returns[p][c].size() != 0 && returns[p][c][0] <= cycle) begin
          credit_now[p][c] = 1'b1;
        end
      end
    end
    io_txreq_credit = credit_now[IO][0];
    io_txrsp_credit = credit_now[IO][1];
    io_txdat_credit = credit_now[IO][2];
    for (int p = 0; p < NC; p++) begin
      cpu_txreq_credit[p] = credit_now[p][0];
      cpu_txrsp_credit[p] = credit_now[p][1];
      cpu_txdat_credit[p] = credit_now[p][2];
    end

    // data buffer: read ready at random, answers two cycles after a read is taken
    dt_eg_read_ready = $urandom_range(99) < 75;
    dt_eg_response_q = '0;
    dt_eg_data_q     = random_row();
    dt_eg_poison_q   = poison_t'($urandom);
    if (reads.size() != 0 && reads[0].due == cycle) begin
      int t = flat_of(reads[0].id);
      dt_eg_response_q = '{valid: 1'b1, id: reads[0].id, beat: reads[0].beat, uncorrectable: 1'b0};
      dt_eg_data_q     = buffer_data[t][reads[0].beat];
      dt_eg_poison_q   = buffer_poison[t][reads[0].beat];
    end

    // memory R beats for trackers reading memory
    mem_all_r_q        = '0;
    mem_all_r_data_q   = random_row();
    mem_all_r_poison_q = poison_t'($urandom);
    if ($urandom_range(99) < 35) begin
      int start = $urandom_range(HOME_TRACKERS - 1);
      for (int k = 0; k < HOME_TRACKERS; k++) begin
        int t = (start + k) % HOME_TRACKERS;
        if (job[t].kind == JOB_DATA && job[t].memory != '0) begin
          int row = first_row(job[t].memory);
          int draw = $urandom_range(99);
          mem_all_r_q = '{
              valid: 1'b1,
              id: identity(t),
              beat: 1'(row),
              last: (job[t].memory == (2'b1 << row)),
              status: (draw < 5) ? FAB_NONDATA_ERR : (draw < 10) ? FAB_DATA_ERR : FAB_OK
          };
          break;
        end
      end
    end
  endtask

  // NEW WORK
  // Applied at the edge after every check, so a new job shows its want in the next cycle.
  task automatic new_work();
    if (!traffic_on) return;
    for (int k = 0; k < 3; k++) begin
      int t = $urandom_range(NT - 1);
      int p;
      mkc_tag_t tag;
      int draw = $urandom_range(99);
      if (job[t].kind != JOB_IDLE || $urandom_range(99) < 50 || read_owed(t)) continue;
      if (t >= HOME_TRACKERS + IO_WRITE_TRACKERS) continue;
      p = (t >= HOME_TRACKERS) ? IO : $urandom_range(NC);
      if (p == IO && (!io_link_rst_n || in_all_link_down)) continue;
      tag = mkc_tag_t'($urandom);
      if (tag_busy(p, tag)) continue;
      job[t] = idle_job(p, tag);
      if (t >= HOME_TRACKERS) begin
        job[t].kind = (draw < 50) ? JOB_GRANT : JOB_COMPLETION;
      end else if (draw < 15) begin
        job[t].kind = JOB_GRANT;
      end else if (draw < 30) begin
        job[t].kind = JOB_COMPLETION;
      end else begin
        job[t].kind = JOB_DATA;
      end
      job[t].status[0] = mkc_fab_status_e'($urandom_range(2));
      job[t].status[1] = mkc_fab_status_e'($urandom_range(2));
      job[t].state = mkc_chi_state_e'($urandom_range(2));
      if (job[t].kind == JOB_COMPLETION && $urandom_range(1)) job[t].status[0] = FAB_OK;
      if (job[t].kind == JOB_DATA) begin
        bit [1:0] rows = (ROWS == 2) ? 2'b11 : 2'b01;
        if ($urandom_range(1)) begin
          job[t].memory = rows;
        end else begin
          job[t].ready = rows;
          for (int r = 0; r < ROWS; r++) begin
            if ($urandom_range(99) < 80) job[t].status[r] = FAB_OK;
            if (job[t].status[r] != FAB_NONDATA_ERR) begin
              buffer_data[t][r]   = random_row();
              buffer_poison[t][r] = poison_t'($urandom);
              job[t].written[r]   = 1'b1;
            end
          end
        end
      end
    end
    for (int p = 0; p < NC; p++) begin
      if (snoops[p].size() < 8 && $urandom_range(99) < 15) begin
        snoops[p].push_back('{
            valid: 1'b1,
            kind: mkc_chi_rxreq_e'($urandom_range(2)),
            id: identity($urandom_range(NT - 1)),
            line_addr: {$urandom, $urandom}
        });
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (p == IO && (!io_link_rst_n || in_all_link_down)) continue;
      if (retries[p].size() < 4 && $urandom_range(99) < 3) retries[p].push_back($urandom);
      if ($urandom_range(99) < 3) credit_grants[p]++;
    end
  endtask

  // EXPECTATIONS
  function automatic void expect_message(int p, message_t message);
    expected[p].push_back(message);
  endfunction

  function automatic message_t blank(int channel, int kind, int due);
    message_t message;
    message.channel = channel;
    message.kind = kind;
    message.due = due;
    message.id = '0;
    message.line = '0;
    message.tag = '0;
    message.status = FAB_OK;
    message.state = CHI_STATE_S;
    message.beat = 1'b0;
    message.data = '0;
    message.poison = '0;
    return message;
  endfunction

  // RECEIVE
  // A message at a port must hold a credit and match the oldest expectation of its kind.
  function automatic void receive(int p, message_t seen);
    int match = -1;
    foreach (expected[p][i]) begin
      message_t want = expected[p][i];
      if (want.channel != seen.channel || want.kind != seen.kind) continue;
      if (seen.channel == 0 && seen.kind <= int'(CHI_SNP_ONCE)) begin
        match = i;  // snoops in queue order
        break;
      end
      if (seen.channel == 0 && seen.kind == int'(CHI_CREDIT_GRANT)) begin
        match = i;
        break;
      end
      if (seen.channel == 1 && seen.kind == int'(FAB_RETRY)) begin
        match = i;
        break;
      end
      if (want.tag == seen.tag && (seen.channel != 2 || want.beat == seen.beat)) begin
        match = i;
        break;
      end
    end
    if (credits[p][seen.channel] == 0) begin
      fail($sformatf("port %0d channel %0d message without a credit", p, seen.channel));
    end else begin
      credits[p][seen.channel]--;
      returns[p][seen.channel].push_back(cycle + 1 + $urandom_range(5));
    end
    received[seen.channel]++;
    if (match < 0) begin
      fail($sformatf("port %0d unexpected message %p", p, seen));
      return;
    end
    begin
      message_t want = expected[p][match];
      if (seen.id != want.id || seen.line != want.line || seen.status != want.status ||
          seen.state != want.state || seen.tag != want.tag || seen.beat != want.beat) begin
        fail($sformatf("port %0d message %p, expected %p", p, seen, want));
      end
      if (seen.channel == 2 && (seen.data != want.data || seen.poison != want.poison)) begin
        fail($sformatf("port %0d tag %0d beat %0d data or poison differ", p, seen.tag,
                       seen.beat));
      end
    end
    expected[p].delete(match);
  endfunction

  task automatic observe();
    for (int p = 0; p < NC; p++) begin
      message_t seen;
      if (cpu_txreq_valid[p]) begin
        seen = blank(0, int'(cpu_txreq[p].kind), 0);
        seen.id = cpu_txreq[p].id;
        seen.line = cpu_txreq[p].line_addr;
        if (cpu_txreq[p].kind == CHI_DBGRANT) begin
          seen.tag = cpu_txreq[p].id[TAG_W-1:0];
        end
        if (cpu_txreq[p].slice != slice_id) fail("request with a wrong slice");
        receive(p, seen);
      end
      if (cpu_txrsp_valid[p]) begin
        seen = blank(1, int'(cpu_txrsp[p].kind), 0);
        seen.tag = cpu_txrsp[p].tag;
        seen.status = cpu_txrsp[p].status;
        if (cpu_txrsp[p].slice != slice_id) fail("response with a wrong slice");
        receive(p, seen);
      end
      if (cpu_txdat_valid[p]) begin
        seen = blank(2, 0, 0);
        seen.tag = cpu_txdat[p].tag;
        seen.beat = cpu_txdat[p].beat;
        seen.status = cpu_txdat[p].status;
        seen.state = cpu_txdat[p].state;
        seen.data = cpu_txdat_data[p];
        seen.poison = cpu_txdat_poison[p];
        if (cpu_txdat[p].slice != slice_id) fail("data flit with a wrong slice");
        receive(p, seen);
      end
    end
    if (!io_link_rst_n && (io_txreq_valid || io_txrsp_valid || io_txdat_valid)) begin
      fail("I/O port message during its link reset");
    end
    if (in_all_link_down && (io_txreq_valid || io_txrsp_valid || io_txdat_valid)) begin
      fail("I/O port message while its link is down");
    end
    if (io_txreq_valid) begin
      message_t seen = blank(0, (io_txreq.kind == FAB_CREDIT_GRANT) ? int'(CHI_CREDIT_GRANT) :
                                                                       int'(CHI_DBGRANT), 0);
      seen.tag = io_txreq.tag;
      if (io_txreq.kind == FAB_DBGRANT) seen.id = mkc_hn_id_t'(io_txreq.tag);
      else if (io_txreq.tag != 0) fail("I/O credit grant with a tag");
      if (io_txreq.slice != slice_id) fail("I/O request with a wrong slice");
      receive(IO, seen);
    end
    if (io_txrsp_valid) begin
      message_t seen = blank(1, int'(io_txrsp.kind), 0);
      seen.tag = io_txrsp.tag;
      seen.status = io_txrsp.status;
      if (io_txrsp.slice != slice_id) fail("I/O response with a wrong slice");
      receive(IO, seen);
    end
    if (io_txdat_valid) begin
      message_t seen = blank(2, 0, 0);
      seen.tag = io_txdat.tag;
      seen.beat = io_txdat.beat;
      seen.status = io_txdat.status;
      seen.data = io_txdat_data;
      seen.poison = io_txdat_poison;
      seen.state = CHI_STATE_S;
      receive(IO, seen);
    end
  endtask

  // STEP
  // Runs at each rising edge: outputs of the cycle first, then the events of the cycle.
  task automatic step();
    observe();

    // credits counted by the agents
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 3; c++) begin
        if (!credit_now[p][c]) continue;
        credits[p][c]++;
        if (to_hand[p][c] != 0) to_hand[p][c]--;
        else void'(returns[p][c].pop_front());
      end
    end

    // sent pulses and takes become expectations
    for (int t = 0; t < NT; t++) begin
      mkc_hn_tx_want_t want = tk_all_want_q[t];
      int p = job[t].port;
      if (eg_tk_grant_sent[t]) begin
        message_t message = blank(0, int'(CHI_DBGRANT), cycle + 1);
        message.tag = want.tag;
        message.id = mkc_hn_id_t'(want.tag);
        expect_message(p, message);
        job[t].kind = JOB_IDLE;
      end
      if (eg_tk_completion_sent[t]) begin
        message_t message = blank(1, int'(FAB_COMPLETION), cycle + 1);
        message.tag = want.tag;
        message.status = want.completion_status;
        expect_message(p, message);
        job[t].kind = JOB_IDLE;
      end
      if (eg_tk_data_sent[t]) begin
        message_t message = blank(2, 0, cycle + DATA_BOUND);
        int row;
        message.tag = want.tag;
        if (want.data) begin
          row = want.data_beat;
          message.status = want.data_status;
          message.state = (p == IO) ? CHI_STATE_S : want.data_state;
          if (want.data_status != FAB_NONDATA_ERR) begin
            message.data = buffer_data[t][row];
            message.poison = buffer_poison[t][row];
            if (!job[t].written[row]) fail($sformatf("tracker %0d row %0d sent unwritten", t, row));
            picked.push_back('{due: 0, id: identity(t), beat: 1'(row)});
          end else begin
            nondata_flits++;
          end
          job[t].ready[row] = 1'b0;
        end else if (mem_all_r_q.valid && flat_of(mem_all_r_q.id) == t && want.data_bypass) begin
          row = mem_all_r_q.beat;
          message.due = cycle + 1;
          message.status = mem_all_r_q.status;
          message.state = (p == IO || mem_all_r_q.status == FAB_NONDATA_ERR) ? CHI_STATE_S :
                                                                              want.data_state;
          message.data = mem_all_r_data_q;
          message.poison = mem_all_r_poison_q;
          job[t].memory[row] = 1'b0;
          bypassed++;
        end else begin
          fail($sformatf("data sent pulse for tracker %0d with nothing to send", t));
          row = 0;
        end
        message.beat = 1'(row);
        expect_message(p, message);
      end
    end
    for (int p = 0; p < NC; p++) begin
      if (eg_sn_snoop_taken[p]) begin
        mkc_hn_snoop_message_t snoop = snoops[p].pop_front();
        message_t message = blank(0, int'(snoop.kind), cycle + 1);
        message.id = snoop.id;
        message.line = snoop.line_addr;
        expect_message(p, message);
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (eg_in_retry_taken[p]) begin
        message_t message = blank(1, int'(FAB_RETRY), cycle + 1);
        message.tag = retries[p].pop_front();
        expect_message(p, message);
      end
      if (eg_in_credit_grant_taken[p]) begin
        expect_message(p, blank(0, int'(CHI_CREDIT_GRANT), cycle + 1));
        credit_grants[p]--;
      end
    end

    // memory beats not taken by the bypass land in the buffer
    if (mem_all_r_q.valid) begin
      int t = flat_of(mem_all_r_q.id);
      int row = mem_all_r_q.beat;
      if (job[t].memory[row]) begin
        job[t].memory[row] = 1'b0;
        job[t].ready[row] = 1'b1;
        job[t].status[row] = mem_all_r_q.status;
        buffer_data[t][row] = mem_all_r_data_q;
        buffer_poison[t][row] = mem_all_r_poison_q;
        job[t].written[row] = 1'b1;
      end
    end
    for (int t = 0; t < NT; t++) begin
      if (job[t].kind == JOB_DATA && job[t].ready == '0 && job[t].memory == '0) begin
        job[t].kind = JOB_IDLE;
      end
    end

    // buffer reads taken
    if (reads.size() != 0 && reads[0].due == cycle) void'(reads.pop_front());
    if (eg_dt_read.valid && dt_eg_read_ready) begin
      if (picked.size() == 0 || eg_dt_read.merge || eg_dt_read.line != DBUF_OWN ||
          picked[0].id != eg_dt_read.id || picked[0].beat != eg_dt_read.beat) begin
        fail($sformatf("buffer read %p out of pick order", eg_dt_read));
      end
      if (picked.size() != 0) void'(picked.pop_front());
      reads.push_back('{due: cycle + 2, id: eg_dt_read.id, beat: eg_dt_read.beat});
    end

    // late messages
    for (int p = 0; p < NP; p++) begin
      foreach (expected[p][i]) begin
        if (expected[p][i].due < cycle) begin
          fail($sformatf("port %0d message %p not sent by cycle %0d", p, expected[p][i],
                         expected[p][i].due));
          expected[p].delete(i);
          break;
        end
      end
    end

    new_work();
  endtask

  // MAIN
  initial begin
    int seed;
    int reset_at;
    int link_at;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    slice_id = 3'($urandom);
    rst_n = 1'b0;
    io_link_rst_n = 1'b1;
    in_all_link_down = 1'b1;
    link_old = 1'b0;
    up_at = 1 + $urandom_range(8);
    cycle = 0;
    errors = 0;
    traffic_on = 1'b1;
    stand_in_reset(1'b0);
    drive();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_at = CYCLES / 2 + $urandom_range(CYCLES / 4);
    link_at = CYCLES / 5 + $urandom_range(CYCLES / 5);

    while (cycle < CYCLES) begin
      drive();
      @(posedge clk);
      step();
      cycle++;
      @(negedge clk);
      // The link is down from the cycle after the link reset until the old I/O jobs are gone.
      if (!io_link_rst_n) in_all_link_down = 1'b1;
      if (!io_link_rst_n && $urandom_range(99) < 30) io_link_rst_n = 1'b1;
      if (link_old && cycle >= abandon_at) begin
        for (int t = 0; t < NT; t++) if (job[t].port == IO) job[t] = idle_job(0, '0);
        link_old = 1'b0;
      end
      if (in_all_link_down && io_link_rst_n && !link_old && cycle >= up_at) begin
        in_all_link_down = 1'b0;
      end
      if (cycle % 2500 == link_at % 2500 && cycle < CYCLES - 2000) begin
        // link reset of the I/O port in the middle of traffic, old I/O wants held a while
        job_t kept [NT];
        kept = job;
        io_link_rst_n = 1'b0;
        stand_in_reset(1'b1);
        job = kept;
        link_old = 1'b1;
        abandon_at = cycle + 1 + $urandom_range(4);
        up_at = abandon_at + $urandom_range(3);
        link_resets++;
      end
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        in_all_link_down = 1'b1;
        link_old = 1'b0;
        up_at = cycle + 1 + $urandom_range(8);
        stand_in_reset(1'b0);
        drive();
        repeat (2) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (cycle == CYCLES - 1500) traffic_on = 1'b0;
    end

    for (int p = 0; p < NP; p++) begin
      if (expected[p].size() != 0) fail($sformatf("port %0d has %0d messages never sent", p,
                                                  expected[p].size()));
    end
    for (int t = 0; t < NT; t++) begin
      if (job[t].kind != JOB_IDLE) fail($sformatf("tracker %0d still wants to send", t));
    end
    $display("RESULT requests %0d, responses %0d, data flits %0d (%0d bypassed, %0d non-data)",
             received[0], received[1], received[2], bypassed, nondata_flits);
    $display("RESULT link resets %0d", link_resets);
    if (received[2] < 1000 || bypassed < 100 || nondata_flits < 20 || link_resets < 5) begin
      fail("too little traffic");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
