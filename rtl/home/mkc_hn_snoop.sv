// Home snoop unit: snoop queues per CPU port, pending responses and snoop data per tracker.
module mkc_hn_snoop
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  logic                     clk,
  input  logic                     rst_n,

  // PIPELINE
  input  mkc_hn_snoop_request_t    pl_sn_snoop,
  output logic                     sn_pl_ready_q,

  // INGRESS
  input  mkc_hn_snoop_response_t   in_sn_response [NUM_CPU_PORTS],
  output mkc_hn_snoop_expect_t     sn_in_expect_q [NUM_TRACKERS],
  output mkc_hn_presence_t         sn_in_drop_q [NUM_TRACKERS],      // agents whose data is dropped
  input  logic [NUM_CPU_PORTS-1:0] in_sn_dropped,                    // last dropped flit taken
  input  mkc_hn_tracker_t          in_sn_dropped_id [NUM_CPU_PORTS],

  // DATA BUFFER
  input  mkc_hn_dbuf_written_t     dt_all_written,

  // TRACKERS
  output mkc_hn_snoop_done_t       sn_tk_done,
  output mkc_hn_presence_t         sn_tk_pending_q [NUM_TRACKERS],  // responses or data missing

  // EGRESS
  output mkc_hn_snoop_message_t    sn_eg_snoop_q [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] eg_sn_snoop_taken,

  // ERRORS
  output mkc_hn_err_event_t        sn_rg_err [SN_ERR_PORTS]
);

  localparam int unsigned LEVEL_W = $clog2(SNOOP_QUEUE_DEPTH + 1);
  localparam int unsigned FLAT_W = $clog2(NUM_TRACKERS);
  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_presence_t'((1 << NUM_CPU_PORTS) - 1);

  typedef logic [FLAT_W-1:0] mkc_hn_flat_t;
  typedef logic [LEVEL_W-1:0] mkc_hn_level_t;

  function automatic mkc_hn_tracker_t identity(int unsigned flat);
    mkc_hn_tracker_t id;
    if (flat < HOME_TRACKERS) begin
      id = '{kind: HN_KIND_HOME, index: mkc_hn_index_t'(flat)};
    end else if (flat < HOME_TRACKERS + IO_WRITE_TRACKERS) begin
      id = '{kind: HN_KIND_IO_WRITE, index: mkc_hn_index_t'(flat - HOME_TRACKERS)};
    end else begin
      id = '{
          kind: HN_KIND_EVICT,
          index: mkc_hn_index_t'(flat - HOME_TRACKERS - IO_WRITE_TRACKERS)
      };
    end
    return id;
  endfunction

  function automatic logic known(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < HOME_TRACKERS;
      HN_KIND_IO_WRITE: return int'(id.index) < IO_WRITE_TRACKERS;
      HN_KIND_EVICT:    return int'(id.index) < EVICT_TRACKERS;
      default:          return 1'b0;
    endcase
  endfunction

  // SNOOP QUEUES
  // A shifting queue per port keeps its head in entry 0, so the egress sees a flop.
  mkc_hn_snoop_message_t queue_q [NUM_CPU_PORTS][SNOOP_QUEUE_DEPTH];
  mkc_hn_level_t         level_q [NUM_CPU_PORTS];
  mkc_hn_level_t         level_d [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] push;
  logic [NUM_CPU_PORTS-1:0] pop;
  logic [NUM_CPU_PORTS-1:0] room;
  mkc_hn_snoop_message_t new_message;

  assign new_message = '{
          valid: 1'b1,
          kind: pl_sn_snoop.kind,
          id: pl_sn_snoop.id,
          line_addr: pl_sn_snoop.line_addr
      };

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_queue
    assign push[p] = pl_sn_snoop.valid & pl_sn_snoop.targets[p];
    assign pop[p]  = eg_sn_snoop_taken[p] & queue_q[p][0].valid;

    always_comb begin
      level_d[p] = level_q[p];
      if (pop[p]) begin
        level_d[p] = level_d[p] - 1'b1;
      end
      if (push[p]) begin
        level_d[p] = level_d[p] + 1'b1;
      end
    end

    // A snoop of the next cycle must fit whatever the egress takes.
    assign room[p] = 32'(level_d[p]) < SNOOP_QUEUE_DEPTH;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q[p] <= '0;
        for (int unsigned e = 0; e < SNOOP_QUEUE_DEPTH; e++) begin
          queue_q[p][e] <= '0;
        end
      end else if (push[p] || pop[p]) begin
        level_q[p] <= level_d[p];
        for (int unsigned e = 0; e < SNOOP_QUEUE_DEPTH; e++) begin
          if (push[p] && (32'(level_q[p]) - 32'(pop[p]) == e)) begin
            queue_q[p][e] <= new_message;
          end else if (pop[p]) begin
            queue_q[p][e] <= (e + 1 < SNOOP_QUEUE_DEPTH) ? queue_q[p][e+1] : '0;
          end
        end
      end
    end

    assign sn_eg_snoop_q[p] = queue_q[p][0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_pl_ready_q <= 1'b0;
    end else begin
      sn_pl_ready_q <= &room;
    end
  end

  // TRACKER RECORDS
  logic [NUM_TRACKERS-1:0] active_q;      // snoops sent, done not yet picked
  mkc_hn_presence_t        pending_q [NUM_TRACKERS];
  mkc_hn_presence_t        kept_q [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] dirty_q;
  logic [NUM_TRACKERS-1:0] exclusive_q;
  mkc_chi_rxreq_e          kind_q [NUM_TRACKERS];
  mkc_hn_snoop_expect_t    expect_q [NUM_TRACKERS];
  mkc_hn_presence_t        drop_q [NUM_TRACKERS];

  // RESPONSES
  // Each port's response is checked against the tracker it names, then applied below.
  mkc_hn_flat_t             response_flat [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] response_known;
  logic [NUM_CPU_PORTS-1:0] response_ok;
  logic [NUM_CPU_PORTS-1:0] response_owner_data;
  logic [NUM_CPU_PORTS-1:0] response_kept;
  logic [NUM_CPU_PORTS-1:0] response_shared_error;
  logic [NUM_CPU_PORTS-1:0] response_data_error;
  mkc_hn_err_event_t        response_err [NUM_CPU_PORTS];

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_response
    mkc_hn_snoop_response_t response;
    logic                   named_active;
    logic                   named_waiting;
    logic                   named_exclusive;
    mkc_chi_rxreq_e         named_kind;

    assign response          = in_sn_response[p];
    assign response_known[p] = known(response.id);
    assign response_flat[p]  = mkc_hn_flat_t'(mkc_hn_flat(response.id, HOME_TRACKERS,
                                                          IO_WRITE_TRACKERS));

    always_comb begin
      named_active    = 1'b0;
      named_waiting   = 1'b0;
      named_exclusive = 1'b0;
      named_kind      = CHI_SNP_SHARED;
      for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
        if (response_flat[p] == mkc_hn_flat_t'(t)) begin
          named_active    = active_q[t];
          named_waiting   = pending_q[t][p] & ~drop_q[t][p] &
                            ~(expect_q[t].valid & (expect_q[t].port == mkc_hn_port_t'(p)));
          named_exclusive = exclusive_q[t];
          named_kind      = kind_q[t];
        end
      end
    end

    assign response_ok[p] = response.valid & response_known[p] & named_active & named_waiting;
    assign response_owner_data[p]   = response_ok[p] & response.data & named_exclusive;
    assign response_data_error[p]   = response_ok[p] & response.data & ~named_exclusive;
    assign response_shared_error[p] = response_ok[p] & response.shared &
                                      (named_kind == CHI_SNP_UNIQUE);

    // A SnpOnce leaves the agent as it was, and a SnpUnique always leaves it invalid.
    always_comb begin
      unique case (named_kind)
        CHI_SNP_SHARED: response_kept[p] = response.shared;
        CHI_SNP_ONCE:   response_kept[p] = 1'b1;
        default:        response_kept[p] = 1'b0;
      endcase
    end

    always_comb begin
      response_err[p]           = '0;
      response_err[p].kind      = ERR_PROTOCOL;
      response_err[p].port      = mkc_hn_port_t'(p);
      response_err[p].id_valid  = response_known[p];
      response_err[p].id        = response.id;
      response_err[p].valid     = (response.valid & ~response_ok[p]) |
                                  response_shared_error[p] | response_data_error[p];
    end
  end

  // DROPPED DATA
  // Data announced by an agent that is not the unique owner is dropped by the ingress, and
  // its pending bit stays set until the last flit is in.
  mkc_hn_flat_t dropped_flat[NUM_CPU_PORTS];

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_dropped
    assign dropped_flat[p] = mkc_hn_flat_t'(mkc_hn_flat(
        in_sn_dropped_id[p], HOME_TRACKERS, IO_WRITE_TRACKERS
    ));
  end

  // TRACKER UPDATE
  mkc_hn_flat_t            issue_flat;
  mkc_hn_flat_t            written_flat;
  logic                    written_snoop;
  logic [NUM_TRACKERS-1:0] done_ready;
  logic [NUM_TRACKERS-1:0] done_grant;
  logic                    done_valid;
  logic [FLAT_W-1:0]       done_index;

  assign issue_flat    = mkc_hn_flat_t'(mkc_hn_flat(pl_sn_snoop.id, HOME_TRACKERS,
                                                    IO_WRITE_TRACKERS));
  assign written_flat  = mkc_hn_flat_t'(mkc_hn_flat(dt_all_written.id, HOME_TRACKERS,
                                                    IO_WRITE_TRACKERS));
  assign written_snoop = dt_all_written.valid & dt_all_written.last &
                         (dt_all_written.source == DATA_SRC_SNOOP);

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_tracker
    logic                 issue_hit;
    logic                 written_hit;
    logic                 response_hit;
    logic                 dropped_hit;
    logic                 update;
    logic                 active_d;
    mkc_hn_presence_t     pending_d;
    mkc_hn_presence_t     kept_d;
    logic                 dirty_d;
    mkc_hn_snoop_expect_t expect_d;
    mkc_hn_presence_t     drop_d;

    assign issue_hit   = pl_sn_snoop.valid & (issue_flat == mkc_hn_flat_t'(t));
    assign written_hit = written_snoop & (written_flat == mkc_hn_flat_t'(t)) & expect_q[t].valid;

    always_comb begin
      active_d  = active_q[t];
      pending_d = pending_q[t];
      kept_d    = kept_q[t];
      dirty_d   = dirty_q[t];
      expect_d  = expect_q[t];
      drop_d    = drop_q[t];
      response_hit = 1'b0;
      dropped_hit  = 1'b0;

      for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
        if (response_ok[p] && response_flat[p] == mkc_hn_flat_t'(t)) begin
          response_hit = 1'b1;
          kept_d[p]    = response_kept[p];
          if (response_owner_data[p]) begin
            expect_d = '{valid: 1'b1, port: mkc_hn_port_t'(p)};
          end else if (response_data_error[p]) begin
            drop_d[p] = 1'b1;
          end else begin
            pending_d[p] = 1'b0;
          end
        end
        if (in_sn_dropped[p] && dropped_flat[p] == mkc_hn_flat_t'(t) && drop_q[t][p]) begin
          dropped_hit  = 1'b1;
          pending_d[p] = 1'b0;
          drop_d[p]    = 1'b0;
        end
      end

      if (written_hit) begin
        for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
          if (expect_q[t].port == mkc_hn_port_t'(p)) begin
            pending_d[p] = 1'b0;
          end
        end
        expect_d = '0;
        dirty_d  = 1'b1;
      end

      if (done_grant[t]) begin
        active_d = 1'b0;
      end
    end

    assign update = response_hit | dropped_hit | written_hit | done_grant[t];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[t]    <= 1'b0;
        pending_q[t]   <= '0;
        kept_q[t]      <= '0;
        dirty_q[t]     <= 1'b0;
        exclusive_q[t] <= 1'b0;
        kind_q[t]      <= CHI_SNP_SHARED;
        expect_q[t]    <= '0;
        drop_q[t]      <= '0;
      end else if (issue_hit) begin
        active_q[t]    <= 1'b1;
        pending_q[t]   <= pl_sn_snoop.targets & PORT_MASK;
        kept_q[t]      <= '0;
        dirty_q[t]     <= 1'b0;
        exclusive_q[t] <= pl_sn_snoop.exclusive;
        kind_q[t]      <= pl_sn_snoop.kind;
        expect_q[t]    <= '0;
        drop_q[t]      <= '0;
      end else if (update) begin
        active_q[t]  <= active_d;
        pending_q[t] <= pending_d;
        kept_q[t]    <= kept_d;
        dirty_q[t]   <= dirty_d;
        expect_q[t]  <= expect_d;
        drop_q[t]    <= drop_d;
      end
    end

    assign done_ready[t]      = active_q[t] & ~(|pending_q[t]);
    assign sn_in_expect_q[t]  = expect_q[t];
    assign sn_in_drop_q[t]    = drop_q[t];
    assign sn_tk_pending_q[t] = pending_q[t];
  end

  // DONE PICK
  // The pick over every tracker is registered before it reaches the tracker state machines.
  mkc_rr_arbiter #(
    .N(NUM_TRACKERS)
  ) u_done_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (done_ready),
    .take_i  (1'b1),
    .valid_o (done_valid),
    .grant_o (done_grant),
    .index_o (done_index)
  );

  mkc_hn_snoop_done_t done_d;
  mkc_hn_snoop_done_t done_q;

  always_comb begin
    done_d = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (done_grant[t]) begin
        done_d.dirty = dirty_q[t];
        done_d.kept  = kept_q[t];
      end
    end
    done_d.valid = done_valid;
    done_d.id    = identity(int'(done_index));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= done_d;
    end
  end

  assign sn_tk_done = done_q;

  // ERRORS
  mkc_hn_err_event_t err_q[NUM_CPU_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
        err_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
        err_q[p] <= response_err[p];
      end
    end
  end

  for (genvar e = 0; e < SN_ERR_PORTS; e++) begin : g_err
    if (e < NUM_CPU_PORTS) begin : g_port
      assign sn_rg_err[e] = err_q[e];
    end else begin : g_none
      assign sn_rg_err[e] = '0;
    end
  end

  // UNUSED FIELDS
  // The row and poison of snoop data matter only to the data buffer.
  logic unused_fields;
  assign unused_fields = ^{dt_all_written.line, dt_all_written.poison};

endmodule
