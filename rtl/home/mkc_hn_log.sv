// Home error events into holding registers, the error log and registered event counts.
module mkc_hn_log
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned IN_CHANNELS      = 3 * NUM_CPU_PORTS + 4,  // ingress lanes, responses, data
  localparam int unsigned IN_PORTS         = NUM_CPU_PORTS + 1,
  localparam int unsigned SOURCES          = IN_ERR_PORTS + PL_ERR_PORTS + TK_ERR_PORTS +
                                             SN_ERR_PORTS + DT_ERR_PORTS + MEM_ERR_PORTS,
  localparam int unsigned COUNT_W          = $clog2(SOURCES + IN_CHANNELS),
  localparam int unsigned LEVEL_W          = $clog2(LOG_DEPTH + 1)
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // ERROR EVENTS
  input  mkc_hn_err_event_t      in_rg_err [IN_ERR_PORTS],
  input  logic [IN_CHANNELS-1:0] in_rg_unexpected_q,           // every channel behind in_rg_err[0]
  input  logic [IN_PORTS-1:0]    in_rg_poisoned_q,             // every port behind in_rg_err[1]
  input  mkc_hn_err_event_t      pl_rg_err [PL_ERR_PORTS],
  input  mkc_hn_err_event_t      tk_rg_err [TK_ERR_PORTS],
  input  mkc_hn_err_event_t      sn_rg_err [SN_ERR_PORTS],
  input  mkc_hn_err_event_t      dt_rg_err [DT_ERR_PORTS],
  input  mkc_hn_err_event_t      mem_rg_err [MEM_ERR_PORTS],
  input  mkc_line_addr_t         pl_all_line_q [NUM_TRACKERS],  // for events naming a tracker
  input  mkc_hn_tx_want_t        tk_all_want_q [NUM_TRACKERS],

  // LOG HEAD
  input  logic                   pop,                          // only while head_valid
  output logic                   head_valid,
  output mkc_hn_err_record_t     head,
  output logic [LEVEL_W-1:0]     level,

  // EVENT COUNTS
  output logic [NUM_ERR_TYPES-1:0] type_seen,
  output logic [NUM_ERR_TYPES-1:0] type_seen_q,
  output logic [COUNT_W-1:0]     type_count_q [NUM_ERR_TYPES],
  output logic [COUNT_W:0]       lost_count_q
);

  localparam int unsigned TYPE_W = $clog2(NUM_ERR_TYPES);
  localparam int unsigned RECORD_W = $bits(mkc_hn_err_record_t);

  // SOURCE MAP
  // Every source in one array, in a fixed order that also breaks ties inside a type. Each
  // source carries the event types its port is for in the package, and only the sources that
  // can name a tracker are completed from it.
  localparam int unsigned PL_FIRST = IN_ERR_PORTS;
  localparam int unsigned TK_FIRST = PL_FIRST + PL_ERR_PORTS;
  localparam int unsigned SN_FIRST = TK_FIRST + TK_ERR_PORTS;
  localparam int unsigned DT_FIRST = SN_FIRST + SN_ERR_PORTS;
  localparam int unsigned MEM_FIRST = DT_FIRST + DT_ERR_PORTS;

  function automatic logic [NUM_ERR_TYPES-1:0] type_bit(mkc_hn_err_type_e kind);
    return NUM_ERR_TYPES'(1) << kind;
  endfunction

  function automatic logic [NUM_ERR_TYPES-1:0] source_types(int unsigned s);
    case (s)
      0:            return type_bit(ERR_PROTOCOL);
      1:            return type_bit(EVT_DATA_POISON);
      PL_FIRST:     return type_bit(EVT_SF_SEC);
      PL_FIRST + 1: return type_bit(ERR_SF_DED);
      TK_FIRST:     return type_bit(ERR_MEM_READ);
      TK_FIRST + 1: return type_bit(ERR_MEM_WRITE);
      TK_FIRST + 2: return type_bit(EVT_MEM_POISON);
      TK_FIRST + 3: begin
        return type_bit(ERR_REQ_TIMEOUT) | type_bit(ERR_MEM_TIMEOUT) | type_bit(ERR_SNP_TIMEOUT);
      end
      DT_FIRST:     return type_bit(EVT_DBUF_SEC);
      DT_FIRST + 1: return type_bit(ERR_DBUF_DED);
      default:      return type_bit(ERR_PROTOCOL);  // snoop responses and memory responses
    endcase
  endfunction

  function automatic logic names_tracker(int unsigned s);
    return (s == 1) || (s >= PL_FIRST && s < SN_FIRST) || (s >= DT_FIRST && s < MEM_FIRST);
  endfunction

  mkc_hn_err_event_t source[SOURCES];

  always_comb begin
    for (int unsigned i = 0; i < IN_ERR_PORTS; i++) begin
      source[i] = in_rg_err[i];
    end
    for (int unsigned i = 0; i < PL_ERR_PORTS; i++) begin
      source[PL_FIRST+i] = pl_rg_err[i];
    end
    for (int unsigned i = 0; i < TK_ERR_PORTS; i++) begin
      source[TK_FIRST+i] = tk_rg_err[i];
    end
    for (int unsigned i = 0; i < SN_ERR_PORTS; i++) begin
      source[SN_FIRST+i] = sn_rg_err[i];
    end
    for (int unsigned i = 0; i < DT_ERR_PORTS; i++) begin
      source[DT_FIRST+i] = dt_rg_err[i];
    end
    for (int unsigned i = 0; i < MEM_ERR_PORTS; i++) begin
      source[MEM_FIRST+i] = mem_rg_err[i];
    end
  end

  // RECORD COMPLETION
  // An event that names a tracker takes the tracker's line, and its requester's port and tag
  // when the source left the tag invalid, in the cycle it reaches the unit.
  mkc_hn_err_record_t source_record[SOURCES];

  for (genvar s = 0; s < SOURCES; s++) begin : g_complete
    if (names_tracker(s)) begin : g_tracker
      mkc_hn_log_complete #(
        .HOME_TRACKERS     (HOME_TRACKERS),
        .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
        .EVICT_TRACKERS    (EVICT_TRACKERS)
      ) u_complete (
        .event_in      (source[s]),
        .pl_all_line_q (pl_all_line_q),
        .tk_all_want_q (tk_all_want_q),
        .record_out    (source_record[s])
      );
    end else begin : g_plain
      always_comb begin
        source_record[s].kind       = source[s].kind;
        source_record[s].port       = source[s].port;
        source_record[s].tag_valid  = source[s].tag_valid;
        source_record[s].tag        = source[s].tag;
        source_record[s].id_valid   = source[s].id_valid;
        source_record[s].id         = source[s].id;
        source_record[s].line_valid = source[s].line_valid;
        source_record[s].line_addr  = source[s].line_addr;
        source_record[s].set_valid  = source[s].set_valid;
        source_record[s].set        = source[s].set;
        source_record[s].way        = source[s].way;
        source_record[s].agents     = source[s].agents;
        source_record[s].answered   = source[s].answered;
      end
    end
  end

  // EVENTS PER TYPE
  // The first ingress source stands for every unexpected message of its cycle, and the
  // second for every poisoned line.
  logic [NUM_ERR_TYPES-1:0] source_hit [SOURCES];
  logic [COUNT_W-1:0]       source_events [SOURCES];
  logic [SOURCES-1:0]       type_hit [NUM_ERR_TYPES];
  logic [SOURCES-1:0]       type_pick [NUM_ERR_TYPES];
  logic [COUNT_W-1:0]       type_count [NUM_ERR_TYPES];
  mkc_hn_err_record_t       type_first [NUM_ERR_TYPES];

  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      source_events[s] = COUNT_W'(1);
    end
    source_events[0] = '0;
    for (int unsigned c = 0; c < IN_CHANNELS; c++) begin
      source_events[0] = source_events[0] + COUNT_W'(in_rg_unexpected_q[c]);
    end
    source_events[1] = '0;
    for (int unsigned p = 0; p < IN_PORTS; p++) begin
      source_events[1] = source_events[1] + COUNT_W'(in_rg_poisoned_q[p]);
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_source_hit
    localparam logic [NUM_ERR_TYPES-1:0] CARRIED = source_types(s);

    for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_type
      if (CARRIED[k]) begin : g_carried
        assign source_hit[s][k] = source[s].valid & (int'(source[s].kind) == k);
      end else begin : g_never
        assign source_hit[s][k] = 1'b0;
      end
      assign type_hit[k][s] = source_hit[s][k];
    end
  end

  for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_type
    mkc_find_first #(
      .N(SOURCES)
    ) u_first (
      .req_i    (type_hit[k]),
      .valid_o  (type_seen[k]),
      .onehot_o (type_pick[k]),
      .index_o  ()
    );

    always_comb begin
      type_count[k] = '0;
      type_first[k] = '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        type_count[k] = type_count[k] + (type_hit[k][s] ? source_events[s] : '0);
        type_first[k] = type_first[k] | (type_pick[k][s] ? source_record[s] : '0);
      end
    end
  end

  // HOLDING REGISTERS
  // A field whose valid bit is clear reads zero.
  function automatic mkc_hn_err_record_t cleared(mkc_hn_err_record_t record_in);
    mkc_hn_err_record_t record;
    record = record_in;
    if (!record.tag_valid) begin
      record.tag = '0;
    end
    if (!record.id_valid) begin
      record.id = '0;
    end
    if (!record.line_valid) begin
      record.line_addr = '0;
    end
    if (!record.set_valid) begin
      record.set = '0;
      record.way = '0;
    end
    return record;
  endfunction

  logic [NUM_ERR_TYPES-1:0] hold_valid_q;
  mkc_hn_err_record_t       hold_q [NUM_ERR_TYPES];
  logic [NUM_ERR_TYPES-1:0] hold_take;       // drained into the log (or lost there) this cycle
  logic [NUM_ERR_TYPES-1:0] hold_load;
  logic [TYPE_W-1:0]        hold_pick_index;
  logic                     hold_pick_valid;
  logic [NUM_ERR_TYPES-1:0] hold_pick;

  mkc_rr_arbiter #(
    .N(NUM_ERR_TYPES)
  ) u_hold_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (hold_valid_q),
    .take_i  (hold_pick_valid),
    .valid_o (hold_pick_valid),
    .grant_o (hold_pick),
    .index_o (hold_pick_index)
  );

  assign hold_take = hold_pick;

  for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_hold
    assign hold_load[k] = type_seen[k] & (~hold_valid_q[k] | hold_take[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[k] <= 1'b0;
      end else if (hold_load[k] || hold_take[k]) begin
        hold_valid_q[k] <= hold_load[k];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[k] <= '0;
      end else if (hold_load[k]) begin
        hold_q[k] <= cleared(type_first[k]);
      end
    end
  end

  // ERROR LOG
  logic                log_push;
  logic                log_room;
  logic                log_lost;
  logic [RECORD_W-1:0] log_head_bits;
  logic                unused_log_ready;

  mkc_fifo #(
    .WIDTH (RECORD_W),
    .DEPTH (LOG_DEPTH)
  ) u_log (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (log_push),
    .in_ready  (unused_log_ready),
    .in_data   (hold_q[hold_pick_index]),
    .out_valid (head_valid),
    .out_ready (pop),
    .out_data  (log_head_bits),
    .level     (level)
  );

  // The log counts as full only when no pop makes room in the same cycle.
  assign log_room = (level != LEVEL_W'(LOG_DEPTH)) | pop;
  assign log_push = hold_pick_valid & log_room;
  assign log_lost = hold_pick_valid & ~log_room;
  assign head     = head_valid ? mkc_hn_err_record_t'(log_head_bits) : '0;

  // EVENT COUNTS
  // Every event of the cycle counts in its type, and every one that found its holding register
  // full, or whose held record found the log full, counts as lost. The counts are registered
  // here so that the counters and the overflow start from flops.
  logic [COUNT_W:0] event_total;
  logic [COUNT_W:0] load_total;
  logic [COUNT_W:0] lost_count;

  always_comb begin
    event_total = '0;
    load_total  = '0;
    for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
      event_total = event_total + (COUNT_W + 1)'(type_count[k]);
      load_total  = load_total + (COUNT_W + 1)'(hold_load[k]);
    end
    lost_count = event_total - load_total + (COUNT_W + 1)'(log_lost);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_seen_q  <= '0;
      lost_count_q <= '0;
      for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
        type_count_q[k] <= '0;
      end
    end else begin
      type_seen_q  <= type_seen;
      lost_count_q <= lost_count;
      for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
        type_count_q[k] <= type_count[k];
      end
    end
  end

endmodule
