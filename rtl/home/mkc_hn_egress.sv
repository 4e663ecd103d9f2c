// Home egress: TX credit counters, per-channel picks and message formatting for every port.
module mkc_hn_egress
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     io_link_rst_n,
  input  logic                     in_all_link_down,  // bridge transactions are abandoned
  input  logic [SLICE_W-1:0]       slice_id,

  // I/O PORT TX
  output logic                     io_txreq_valid,
  output mkc_fab_rxreq_t           io_txreq,
  input  logic                     io_txreq_credit,
  output logic                     io_txrsp_valid,
  output mkc_fab_rxrsp_t           io_txrsp,
  input  logic                     io_txrsp_credit,
  output logic                     io_txdat_valid,
  output mkc_fab_rdat_t            io_txdat,
  output logic [DATA_WIDTH-1:0]    io_txdat_data,
  output logic [POISON_W-1:0]      io_txdat_poison,
  input  logic                     io_txdat_credit,

  // CPU PORTS TX
  output logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid,
  output mkc_chi_rxreq_t           cpu_txreq [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid,
  output mkc_chi_rxrsp_t           cpu_txrsp [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid,
  output mkc_chi_rdat_t            cpu_txdat [NUM_CPU_PORTS],
  output logic [DATA_WIDTH-1:0]    cpu_txdat_data [NUM_CPU_PORTS],
  output logic [POISON_W-1:0]      cpu_txdat_poison [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit,

  // TRACKERS
  input  mkc_hn_tx_want_t          tk_all_want_q [NUM_TRACKERS],
  output logic [NUM_TRACKERS-1:0]  eg_tk_grant_sent,
  output logic [NUM_TRACKERS-1:0]  eg_tk_completion_sent,
  output logic [NUM_TRACKERS-1:0]  eg_tk_data_sent,

  // SNOOP UNIT
  input  mkc_hn_snoop_message_t    sn_eg_snoop_q [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] eg_sn_snoop_taken,

  // INGRESS
  input  mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS],
  output logic [NUM_PORTS-1:0]     eg_in_retry_taken,
  input  logic [NUM_PORTS-1:0]     in_eg_credit_grant_q,
  output logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken,

  // DATA BUFFER READS
  output mkc_hn_dbuf_read_t        eg_dt_read,
  input  logic                     dt_eg_read_ready,
  input  mkc_hn_dbuf_response_t    dt_eg_response_q,
  input  logic [DATA_WIDTH-1:0]    dt_eg_data_q,
  input  logic [POISON_W-1:0]      dt_eg_poison_q,

  // MEMORY R BYPASS
  input  mkc_hn_mem_beat_t         mem_all_r_q,
  input  logic [DATA_WIDTH-1:0]    mem_all_r_data_q,
  input  logic [POISON_W-1:0]      mem_all_r_poison_q
);

  localparam int unsigned IO = NUM_CPU_PORTS;  // I/O port index in per-port arrays
  localparam int unsigned IO_SENDERS = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned HOME_INDEX_W = (HOME_TRACKERS > 1) ? $clog2(HOME_TRACKERS) : 1;
  localparam int unsigned PORT_INDEX_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned INFLIGHT_DEPTH = 4;  // buffer reads between acceptance and response
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_DEPTH + 1);

  typedef enum logic [1:0] {
    CHANNEL_REQ = 2'd0,
    CHANNEL_RSP = 2'd1,
    CHANNEL_DAT = 2'd2
  } mkc_hn_channel_e;

  localparam int unsigned CHANNELS = 3;

  typedef logic [CREDIT_W-1:0] mkc_hn_credit_t;
  typedef logic [PORT_INDEX_W-1:0] mkc_hn_port_index_t;

  localparam mkc_hn_port_index_t IO_INDEX = mkc_hn_port_index_t'(IO);

  // request channel message before the per-port format
  typedef struct packed {
    logic            valid;
    mkc_chi_rxreq_e  kind;
    mkc_hn_id_t      id;
    mkc_line_addr_t  line_addr;
  } mkc_hn_tx_req_t;

  typedef struct packed {
    logic            valid;
    mkc_fab_rxrsp_e  kind;
    mkc_fab_status_e status;
    mkc_tag_t        tag;
  } mkc_hn_tx_rsp_t;

  typedef struct packed {
    logic            valid;
    mkc_fab_status_e status;
    mkc_chi_state_e  state;
    mkc_tag_t        tag;
    logic            beat;
  } mkc_hn_tx_dat_t;

  // data flit header waiting for its buffer read
  typedef struct packed {
    logic               dropped;  // I/O port flit overtaken by a link reset
    mkc_hn_port_index_t port;
    mkc_fab_status_e    status;
    mkc_chi_state_e     state;
    mkc_tag_t           tag;
    logic               beat;
  } mkc_hn_flit_t;

  // Port numbers of the error log to per-port array indices, NUM_PORTS for none.
  function automatic mkc_hn_port_index_t port_index(mkc_hn_port_t port);
    if (port == IO_PORT) begin
      return mkc_hn_port_index_t'(IO);
    end else if (32'(port) < NUM_CPU_PORTS) begin
      return mkc_hn_port_index_t'(port);
    end
    return mkc_hn_port_index_t'(NUM_PORTS);
  endfunction

  // A granted state is meaningless on a flit that carries a non-data error.
  function automatic mkc_chi_state_e flit_state(mkc_fab_status_e status, mkc_chi_state_e state);
    return (status == FAB_NONDATA_ERR) ? CHI_STATE_S : state;
  endfunction

  // PORT STATE
  // Nothing is sent and no credit is counted while a port is in reset. After a link reset the
  // I/O port counts the bridge's credits at once but sends nothing until its link is up again,
  // because until then every message for the bridge belongs to a transaction being abandoned.
  logic [NUM_PORTS-1:0] live;
  logic [NUM_PORTS-1:0] may_send;
  logic [NUM_PORTS-1:0] credit_in [CHANNELS];
  logic [NUM_PORTS-1:0] credit_used [CHANNELS];
  logic [NUM_PORTS-1:0] credit_bypass;  // a second data credit in the cycle of an R bypass
  mkc_hn_credit_t       credit_q [CHANNELS][NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_live
    if (p == IO) begin : g_io
      assign live[p]                   = io_link_rst_n;
      assign may_send[p]               = io_link_rst_n & ~in_all_link_down;
      assign credit_in[CHANNEL_REQ][p] = io_txreq_credit;
      assign credit_in[CHANNEL_RSP][p] = io_txrsp_credit;
      assign credit_in[CHANNEL_DAT][p] = io_txdat_credit;
    end else begin : g_cpu
      assign live[p]                   = 1'b1;
      assign may_send[p]               = 1'b1;
      assign credit_in[CHANNEL_REQ][p] = cpu_txreq_credit[p];
      assign credit_in[CHANNEL_RSP][p] = cpu_txrsp_credit[p];
      assign credit_in[CHANNEL_DAT][p] = cpu_txdat_credit[p];
    end
  end

  // CREDIT COUNTERS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_credit
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_credit
      logic extra;
      logic change;

      assign extra  = (c == CHANNEL_DAT) ? credit_bypass[p] : 1'b0;
      assign change = credit_in[c][p] | credit_used[c][p] | extra;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q[c][p] <= '0;
        end else if (!live[p]) begin
          credit_q[c][p] <= '0;
        end else if (change) begin
          credit_q[c][p] <= credit_q[c][p] + CREDIT_W'(credit_in[c][p]) -
                            CREDIT_W'(credit_used[c][p]) - CREDIT_W'(extra);
        end
      end
    end
  end

  // WANT DECODE
  // Only home trackers send data, and a write tracker answers the I/O port alone, so the
  // picks of the CPU ports and the data pick run over the home trackers, and those of the
  // I/O port over the write trackers as well. Eviction trackers send nothing.
  logic [IO_SENDERS-1:0]    want_at [NUM_PORTS];
  logic [IO_SENDERS-1:0]    want_grant;
  logic [IO_SENDERS-1:0]    want_completion;
  logic [HOME_TRACKERS-1:0] want_data;
  logic [HOME_TRACKERS-1:0] want_bypass;

  for (genvar t = 0; t < IO_SENDERS; t++) begin : g_want
    assign want_grant[t]      = tk_all_want_q[t].grant;
    assign want_completion[t] = tk_all_want_q[t].completion;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      if (t < HOME_TRACKERS) begin : g_home
        assign want_at[p][t] = (port_index(tk_all_want_q[t].port) == mkc_hn_port_index_t'(p));
      end else begin : g_write
        assign want_at[p][t] = (p == IO);
      end
    end
  end

  for (genvar t = 0; t < HOME_TRACKERS; t++) begin : g_want_data
    assign want_data[t]   = tk_all_want_q[t].data;
    assign want_bypass[t] = tk_all_want_q[t].data_bypass;
  end

  // REQUEST CHANNEL
  // Per port a round robin over the trackers' grants and one over the three sources.
  localparam int unsigned REQ_SOURCES = 3;
  localparam int unsigned REQ_SNOOP = 0;
  localparam int unsigned REQ_GRANT = 1;
  localparam int unsigned REQ_CREDIT_GRANT = 2;

  mkc_hn_tx_req_t          req_q [NUM_PORTS];
  logic [NUM_TRACKERS-1:0] grant_onehot [NUM_PORTS];
  logic [NUM_PORTS-1:0]    grant_taken;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
    localparam int unsigned SENDERS = (p == IO) ? IO_SENDERS : HOME_TRACKERS;
    localparam int unsigned SENDER_W = (SENDERS > 1) ? $clog2(SENDERS) : 1;

    logic [SENDERS-1:0]      grant_request;
    logic                    grant_valid;
    logic [SENDERS-1:0]      grant_pick;
    logic [SENDER_W-1:0]     grant_index;
    logic [REQ_SOURCES-1:0]  source_request;
    logic [REQ_SOURCES-1:0]  source_grant;
    logic                    source_valid;
    logic                    fire;
    mkc_tag_t                grant_tag;
    mkc_hn_snoop_message_t   snoop_head;
    mkc_hn_tx_req_t          req_d;

    assign grant_request = SENDERS'(want_grant & want_at[p]);

    mkc_rr_arbiter #(
      .N(SENDERS)
    ) u_grant_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (grant_request),
      .take_i  (grant_taken[p]),
      .valid_o (grant_valid),
      .grant_o (grant_pick),
      .index_o (grant_index)
    );

    assign grant_onehot[p] = NUM_TRACKERS'(grant_pick);

    if (p == IO) begin : g_no_snoop
      assign snoop_head = '0;
    end else begin : g_snoop
      assign snoop_head = sn_eg_snoop_q[p];
    end
    assign source_request[REQ_SNOOP]        = snoop_head.valid;
    assign source_request[REQ_GRANT]        = grant_valid;
    assign source_request[REQ_CREDIT_GRANT] = in_eg_credit_grant_q[p];

    assign fire = may_send[p] & (credit_q[CHANNEL_REQ][p] != '0) & source_valid;

    mkc_rr_arbiter #(
      .N(REQ_SOURCES)
    ) u_source_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (source_request),
      .take_i  (fire),
      .valid_o (source_valid),
      .grant_o (source_grant),
      .index_o ()
    );

    assign grant_taken[p]               = fire & source_grant[REQ_GRANT];
    assign credit_used[CHANNEL_REQ][p]  = fire;
    assign eg_in_credit_grant_taken[p]  = fire & source_grant[REQ_CREDIT_GRANT];

    always_comb begin
      grant_tag = '0;
      for (int unsigned t = 0; t < SENDERS; t++) begin
        grant_tag |= tk_all_want_q[t].tag & {TAG_W{grant_pick[t]}};
      end
    end

    always_comb begin
      req_d = '0;
      if (fire && source_grant[REQ_GRANT]) begin
        req_d = '{valid: 1'b1, kind: CHI_DBGRANT, id: mkc_hn_id_t'(grant_tag), line_addr: '0};
      end else if (fire && source_grant[REQ_CREDIT_GRANT]) begin
        req_d = '{valid: 1'b1, kind: CHI_CREDIT_GRANT, id: '0, line_addr: '0};
      end else if (fire) begin
        req_d = '{
            valid: 1'b1,
            kind: snoop_head.kind,
            id: snoop_head.id,
            line_addr: snoop_head.line_addr
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q[p] <= '0;
      end else begin
        req_q[p] <= req_d;
      end
    end

    if (p != IO) begin : g_snoop_taken
      assign eg_sn_snoop_taken[p] = fire & source_grant[REQ_SNOOP];
    end

    // unused index of the tracker pick
    logic unused_index;
    assign unused_index = ^grant_index;
  end

  // RESPONSE CHANNEL
  localparam int unsigned RSP_SOURCES = 2;
  localparam int unsigned RSP_COMPLETION = 0;
  localparam int unsigned RSP_RETRY = 1;

  mkc_hn_tx_rsp_t          rsp_q [NUM_PORTS];
  logic [NUM_TRACKERS-1:0] completion_onehot [NUM_PORTS];
  logic [NUM_PORTS-1:0]    completion_taken;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    localparam int unsigned SENDERS = (p == IO) ? IO_SENDERS : HOME_TRACKERS;
    localparam int unsigned SENDER_W = (SENDERS > 1) ? $clog2(SENDERS) : 1;

    logic [SENDERS-1:0]      completion_request;
    logic                    completion_valid;
    logic [SENDERS-1:0]      completion_pick;
    logic [SENDER_W-1:0]     completion_index;
    logic [RSP_SOURCES-1:0]  source_request;
    logic [RSP_SOURCES-1:0]  source_grant;
    logic                    source_valid;
    logic                    fire;
    mkc_tag_t                completion_tag;
    mkc_fab_status_e         completion_status;
    mkc_hn_tx_rsp_t          rsp_d;

    assign completion_request = SENDERS'(want_completion & want_at[p]);

    mkc_rr_arbiter #(
      .N(SENDERS)
    ) u_completion_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (completion_request),
      .take_i  (completion_taken[p]),
      .valid_o (completion_valid),
      .grant_o (completion_pick),
      .index_o (completion_index)
    );

    assign completion_onehot[p] = NUM_TRACKERS'(completion_pick);

    assign source_request[RSP_COMPLETION] = completion_valid;
    assign source_request[RSP_RETRY]      = in_eg_retry_q[p].valid;

    assign fire = may_send[p] & (credit_q[CHANNEL_RSP][p] != '0) & source_valid;

    mkc_rr_arbiter #(
      .N(RSP_SOURCES)
    ) u_source_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (source_request),
      .take_i  (fire),
      .valid_o (source_valid),
      .grant_o (source_grant),
      .index_o ()
    );

    assign completion_taken[p]         = fire & source_grant[RSP_COMPLETION];
    assign eg_in_retry_taken[p]        = fire & source_grant[RSP_RETRY];
    assign credit_used[CHANNEL_RSP][p] = fire;

    always_comb begin
      completion_tag    = '0;
      completion_status = FAB_OK;
      for (int unsigned t = 0; t < SENDERS; t++) begin
        completion_tag |= tk_all_want_q[t].tag & {TAG_W{completion_pick[t]}};
        completion_status = mkc_fab_status_e'(completion_status |
                                              (tk_all_want_q[t].completion_status &
                                               {$bits(mkc_fab_status_e) {completion_pick[t]}}));
      end
    end

    always_comb begin
      rsp_d = '0;
      if (fire && source_grant[RSP_COMPLETION]) begin
        rsp_d = '{
            valid: 1'b1,
            kind: FAB_COMPLETION,
            status: completion_status,
            tag: completion_tag
        };
      end else if (fire) begin
        rsp_d = '{valid: 1'b1, kind: FAB_RETRY, status: FAB_OK, tag: in_eg_retry_q[p].tag};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_q[p] <= '0;
      end else begin
        rsp_q[p] <= rsp_d;
      end
    end

    logic unused_index;
    assign unused_index = ^completion_index;
  end

  // SENT PULSES
  always_comb begin
    eg_tk_grant_sent      = '0;
    eg_tk_completion_sent = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (grant_taken[p]) begin
        eg_tk_grant_sent |= grant_onehot[p];
      end
      if (completion_taken[p]) begin
        eg_tk_completion_sent |= completion_onehot[p];
      end
    end
  end

  // DATA CHANNEL
  // A buffer read is picked over the home trackers, registered, and issued from the register.
  // Its response goes to the port two cycles after the read is accepted. A flit with a
  // non-data error needs no read and leaves from the register when its port has no response.
  // An R beat for a tracker waiting on memory goes out directly when its port is free.
  mkc_hn_dbuf_response_t response;
  mkc_hn_flit_t          inflight_q [INFLIGHT_DEPTH];
  logic [INFLIGHT_W-1:0] inflight_level_q;
  mkc_hn_flit_t          head;
  logic [NUM_PORTS-1:0]  response_at;

  typedef struct packed {
    logic          valid;
    logic          nondata;
    mkc_hn_index_t index;
    mkc_hn_flit_t  flit;
  } mkc_hn_pick_t;

  mkc_hn_pick_t          pick_q;
  mkc_hn_pick_t          pick_d;
  logic [NUM_PORTS-1:0]  nondata_at;
  logic                  pick_drain;
  logic                  pick_enable;
  logic                  read_accepted;

  assign response = dt_eg_response_q;
  assign head     = inflight_q[0];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    assign response_at[p] = response.valid & (head.port == mkc_hn_port_index_t'(p));
    assign nondata_at[p]  = pick_q.valid & pick_q.nondata &
                            (pick_q.flit.port == mkc_hn_port_index_t'(p)) & ~response_at[p];
  end

  // R BYPASS
  // The beat's want record and port are AND-OR selects, in parallel with the buffer pick.
  mkc_hn_index_t            beat_index;
  logic                     beat_home;
  logic [HOME_TRACKERS-1:0] beat_onehot;
  mkc_hn_tx_want_t          beat_want;
  logic [NUM_PORTS-1:0]     beat_at;
  logic [NUM_PORTS-1:0]     port_free;
  logic                     bypass;
  logic [NUM_PORTS-1:0]     bypass_at;

  assign beat_index = mem_all_r_q.id.index;
  assign beat_home  = mem_all_r_q.valid & (mem_all_r_q.id.kind == HN_KIND_HOME);

  for (genvar t = 0; t < HOME_TRACKERS; t++) begin : g_beat
    assign beat_onehot[t] = beat_home & (beat_index == mkc_hn_index_t'(t));
  end

  always_comb begin
    beat_want = '0;
    for (int unsigned t = 0; t < HOME_TRACKERS; t++) begin
      beat_want |= tk_all_want_q[t] & {$bits(mkc_hn_tx_want_t) {beat_onehot[t]}};
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bypass_at
    assign beat_at[p]   = |(beat_onehot & want_at[p][HOME_TRACKERS-1:0]);
    assign port_free[p] = may_send[p] & (credit_q[CHANNEL_DAT][p] != '0) & ~response_at[p] &
                          ~nondata_at[p];
  end

  assign bypass    = beat_want.data_bypass & ~beat_want.data & (|(beat_at & port_free));
  assign bypass_at = beat_at & {NUM_PORTS{bypass}};

  // BUFFER READ PICK
  // While a tracker of a port waits for its R beat, the pick leaves the port's last data
  // credit to the bypass. This keeps the beat of the same cycle out of the pick's path.
  logic [NUM_PORTS-1:0]     bypass_wait_at;
  logic [NUM_PORTS-1:0]     port_open;
  logic [HOME_TRACKERS-1:0] data_request;
  logic                     data_valid;
  logic [HOME_TRACKERS-1:0] data_onehot;
  logic [HOME_INDEX_W-1:0]  data_index;
  logic                     data_fire;
  mkc_hn_tx_want_t          data_want;
  mkc_hn_port_index_t       data_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_open
    assign bypass_wait_at[p] = |(want_bypass & want_at[p][HOME_TRACKERS-1:0]);
    assign port_open[p]      = may_send[p] &
                               (credit_q[CHANNEL_DAT][p] > CREDIT_W'(bypass_wait_at[p]));
  end

  always_comb begin
    data_request = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      data_request |= want_data & want_at[p][HOME_TRACKERS-1:0] & {HOME_TRACKERS{port_open[p]}};
    end
  end

  mkc_rr_arbiter #(
    .N(HOME_TRACKERS)
  ) u_data_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (data_request),
    .take_i  (data_fire),
    .valid_o (data_valid),
    .grant_o (data_onehot),
    .index_o (data_index)
  );

  always_comb begin
    data_want = '0;
    for (int unsigned t = 0; t < HOME_TRACKERS; t++) begin
      data_want |= tk_all_want_q[t] & {$bits(mkc_hn_tx_want_t) {data_onehot[t]}};
    end
  end

  assign data_port     = port_index(data_want.port);
  assign read_accepted = eg_dt_read.valid & dt_eg_read_ready;
  assign pick_drain    = pick_q.valid & (pick_q.nondata ? (|nondata_at) : read_accepted);
  assign pick_enable   = ~pick_q.valid | pick_drain;
  assign data_fire     = pick_enable & data_valid;

  always_comb begin
    pick_d = pick_q;
    if (pick_q.flit.port == IO_INDEX && !io_link_rst_n) begin
      pick_d.flit.dropped = 1'b1;
    end
    if (pick_drain) begin
      pick_d.valid = 1'b0;
    end
    if (data_fire) begin
      pick_d = '{
          valid: 1'b1,
          nondata: (data_want.data_status == FAB_NONDATA_ERR),
          index: mkc_hn_index_t'(data_index),
          flit: '{
              dropped: 1'b0,
              port: data_port,
              status: data_want.data_status,
              state: flit_state(data_want.data_status, data_want.data_state),
              tag: data_want.tag,
              beat: data_want.data_beat
          }
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else if (pick_drain || data_fire || !io_link_rst_n) begin
      pick_q <= pick_d;
    end
  end

  always_comb begin
    eg_dt_read       = '0;
    eg_dt_read.valid = pick_q.valid & ~pick_q.nondata;
    eg_dt_read.id    = '{kind: HN_KIND_HOME, index: pick_q.index};
    eg_dt_read.line  = DBUF_OWN;
    eg_dt_read.merge = 1'b0;
    eg_dt_read.beat  = pick_q.flit.beat;
  end

  // A tracker never wants a buffer flit and the bypass at once, so the two never meet.
  logic [HOME_TRACKERS-1:0] data_sent;

  assign data_sent       = (data_onehot & {HOME_TRACKERS{data_fire}}) |
                           (beat_onehot & {HOME_TRACKERS{bypass}});
  assign eg_tk_data_sent = NUM_TRACKERS'(data_sent);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_data_credit
    assign credit_used[CHANNEL_DAT][p] = data_fire & (data_port == mkc_hn_port_index_t'(p));
    assign credit_bypass[p]            = bypass_at[p];
  end

  // READS IN FLIGHT
  // Headers wait in read order, because the buffer answers in request order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_level_q <= '0;
      for (int unsigned e = 0; e < INFLIGHT_DEPTH; e++) begin
        inflight_q[e] <= '0;
      end
    end else if (read_accepted || response.valid || !io_link_rst_n) begin
      inflight_level_q <= inflight_level_q + INFLIGHT_W'(read_accepted) -
                          INFLIGHT_W'(response.valid);
      for (int unsigned e = 0; e < INFLIGHT_DEPTH; e++) begin
        if (read_accepted && (32'(inflight_level_q) - 32'(response.valid) == e)) begin
          inflight_q[e]              <= pick_q.flit;
          inflight_q[e].dropped      <= pick_q.flit.dropped |
                                        (pick_q.flit.port == IO_INDEX & ~io_link_rst_n);
        end else if (response.valid) begin
          inflight_q[e] <= (e + 1 < INFLIGHT_DEPTH) ? inflight_q[e+1] : '0;
          if (e + 1 < INFLIGHT_DEPTH && inflight_q[e+1].port == IO_INDEX && !io_link_rst_n) begin
            inflight_q[e].dropped <= 1'b1;
          end
        end else if (inflight_q[e].port == IO_INDEX && !io_link_rst_n) begin
          inflight_q[e].dropped <= 1'b1;
        end
      end
    end
  end

  // TX DATA REGISTERS
  mkc_hn_tx_dat_t        dat_q [NUM_PORTS];
  logic [DATA_WIDTH-1:0] dat_data_q [NUM_PORTS];
  logic [POISON_W-1:0]   dat_poison_q [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dat
    mkc_hn_tx_dat_t        dat_d;
    logic [DATA_WIDTH-1:0] data_d;
    logic [POISON_W-1:0]   poison_d;
    logic                  load;

    always_comb begin
      dat_d    = '0;
      data_d   = '0;
      poison_d = '0;
      if (response_at[p]) begin
        dat_d = '{
            valid: ~head.dropped,
            status: head.status,
            state: head.state,
            tag: head.tag,
            beat: head.beat
        };
        data_d   = dt_eg_data_q;
        poison_d = dt_eg_poison_q;
      end else if (nondata_at[p]) begin
        dat_d = '{
            valid: ~pick_q.flit.dropped,
            status: FAB_NONDATA_ERR,
            state: CHI_STATE_S,
            tag: pick_q.flit.tag,
            beat: pick_q.flit.beat
        };
      end else if (bypass_at[p]) begin
        dat_d = '{
            valid: 1'b1,
            status: mem_all_r_q.status,
            state: flit_state(mem_all_r_q.status, beat_want.data_state),
            tag: beat_want.tag,
            beat: mem_all_r_q.beat
        };
        data_d   = mem_all_r_data_q;
        poison_d = mem_all_r_poison_q;
      end
      dat_d.valid = dat_d.valid & live[p];
    end

    // The row registers load only with a flit, to keep 512-bit flops quiet.
    assign load = dat_d.valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dat_q[p] <= '0;
      end else begin
        dat_q[p] <= dat_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dat_data_q[p]   <= '0;
        dat_poison_q[p] <= '0;
      end else if (load) begin
        dat_data_q[p]   <= data_d;
        dat_poison_q[p] <= poison_d;
      end
    end
  end

  // PORT FORMATS
  // The I/O port's outputs follow its link reset at once, the rest follow the registers.
  assign io_txreq_valid = req_q[IO].valid & io_link_rst_n;
  assign io_txreq = '{
          kind: (req_q[IO].kind == CHI_CREDIT_GRANT) ? FAB_CREDIT_GRANT : FAB_DBGRANT,
          slice: slice_id,
          tag: mkc_tag_t'(req_q[IO].id)
      };
  assign io_txrsp_valid = rsp_q[IO].valid & io_link_rst_n;
  assign io_txrsp = '{
          kind: rsp_q[IO].kind,
          status: rsp_q[IO].status,
          slice: slice_id,
          tag: rsp_q[IO].tag
      };
  assign io_txdat_valid = dat_q[IO].valid & io_link_rst_n;
  assign io_txdat = '{status: dat_q[IO].status, tag: dat_q[IO].tag, beat: dat_q[IO].beat};
  assign io_txdat_data = dat_data_q[IO];
  assign io_txdat_poison = dat_poison_q[IO];

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_cpu_out
    assign cpu_txreq_valid[p] = req_q[p].valid;
    assign cpu_txreq[p] = '{
            kind: req_q[p].kind,
            slice: slice_id,
            id: req_q[p].id,
            line_addr: req_q[p].line_addr
        };
    assign cpu_txrsp_valid[p] = rsp_q[p].valid;
    assign cpu_txrsp[p] = '{
            kind: rsp_q[p].kind,
            status: rsp_q[p].status,
            slice: slice_id,
            tag: rsp_q[p].tag
        };
    assign cpu_txdat_valid[p] = dat_q[p].valid;
    assign cpu_txdat[p] = '{
            status: dat_q[p].status,
            state: dat_q[p].state,
            slice: slice_id,
            tag: dat_q[p].tag,
            beat: dat_q[p].beat
        };
    assign cpu_txdat_data[p] = dat_data_q[p];
    assign cpu_txdat_poison[p] = dat_poison_q[p];
  end

  // UNUSED FIELDS
  // The I/O port has no state or line field, and the buffer's identity and status are
  // checked against the read order by the checker.
  logic unused_fields;
  assign unused_fields = ^{req_q[IO].line_addr, req_q[IO].id[HN_ID_W-1:TAG_W], dat_q[IO].state,
                           response.id, response.beat, response.uncorrectable, mem_all_r_q.last,
                           beat_want.grant, beat_want.completion, beat_want.completion_status,
                           beat_want.data_beat, beat_want.data_status, beat_want.port, data_want.grant,
                           data_want.completion, data_want.completion_status, data_want.data,
                           data_want.data_bypass};

endmodule
