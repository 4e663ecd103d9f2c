// Home request pipeline: hazard CAM and wait chains, snoop filter banks, lookup, decide and update.
module mkc_hn_pipeline
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // INGRESS
  input  mkc_hn_request_t         in_pl_request_q,
  output logic                    pl_in_ready_q,      // low when a waiter takes the slot
  output logic                    pl_in_init_done_q,  // every way written invalid after reset
  input  logic                    in_all_link_down,   // bridge lookups are dropped

  // TRACKERS
  output mkc_hn_alloc_t           pl_tk_alloc,        // hazard stage
  output mkc_hn_load_t            pl_tk_load,         // decide stage
  input  mkc_hn_sf_write_t        tk_pl_sf_write_q,
  output logic                    pl_tk_sf_write_ready_q,
  input  logic [NUM_TRACKERS-1:0] tk_all_free,        // transaction ended, next waiter goes
  output mkc_line_addr_t          pl_all_line_q [NUM_TRACKERS],

  // SNOOP UNIT
  output mkc_hn_snoop_request_t   pl_sn_snoop,        // decide stage, with the load
  input  logic                    sn_pl_ready_q,      // room in every snoop queue

  // ERRORS
  output mkc_hn_err_event_t       pl_rg_err [PL_ERR_PORTS]
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned FLAT_W = $clog2(NUM_TRACKERS);
  localparam int unsigned EVICT_BASE = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned EVICT_W = (EVICT_TRACKERS > 1) ? $clog2(EVICT_TRACKERS) : 1;
  localparam int unsigned SET_BITS = $clog2(SF_SETS);
  localparam int unsigned BANK_SETS = SF_SETS / SF_BANKS;
  localparam int unsigned BANK_SET_W = (SET_BITS > SF_BANK_W) ? SET_BITS - SF_BANK_W : 1;
  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - SET_BITS;
  localparam int unsigned DATA_BITS = STORED_TAG_W + MAX_CPU_PORTS + 2;
  localparam int unsigned STORED_W = DATA_BITS + SF_CHECK_W;
  localparam int unsigned WAY_IDX_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1;

  localparam mkc_hn_presence_t CPU_PORT_MASK = mkc_hn_presence_t'((1 << NUM_CPU_PORTS) - 1);

  typedef logic [FLAT_W-1:0] flat_t;
  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [SF_BANK_W-1:0] bank_t;
  typedef logic [BANK_SET_W-1:0] bank_set_t;
  typedef logic [SF_WAYS-1:0] way_mask_t;

  typedef struct packed {
    logic                    valid;
    logic                    exclusive;
    mkc_hn_presence_t        presence;
    logic [STORED_TAG_W-1:0] tag;
  } stored_entry_t;

  // hazard stage item, a new request or a re-entering one
  typedef struct packed {
    logic            valid;
    logic            is_new;
    mkc_hn_tracker_t id;
    flat_t           flat;
    mkc_hn_op_e      op;
    mkc_hn_port_t    port;
    mkc_tag_t        tag;
    mkc_line_addr_t  line_addr;
  } hazard_item_t;

  typedef struct packed {
    mkc_hn_pl_context_t item;
    flat_t              flat;
  } stage_t;

  // decide stage register
  typedef struct packed {
    stage_t                stage;
    mkc_hn_pl_match_t      match;
    mkc_hn_sf_entry_t      hit_entry;
    logic                  allocate;       // a miss that needs a new entry
    mkc_hn_sf_entry_t      victim_entry;
    mkc_line_addr_t        victim_line;
    logic                  next_found;     // the candidate after the victim
    mkc_hn_way_t           next_way;
    mkc_hn_sf_entry_t      next_entry;
    mkc_line_addr_t        next_line;
    logic                  snoop_valid;    // snoop of a hit
    mkc_chi_rxreq_e        snoop_kind;
    mkc_hn_presence_t      snoop_targets;
    logic                  snoop_exclusive;
    mkc_hn_way_t           correct_way;
    mkc_hn_sf_entry_t      correct_entry;
  } decide_t;

  function automatic flat_t flat_of(mkc_hn_tracker_t id);
    return flat_t'(mkc_hn_flat(id, HOME_TRACKERS, IO_WRITE_TRACKERS));
  endfunction

  // STATE
  logic                  init_active_q;
  bank_set_t             init_set_q;
  hazard_item_t          h_q;
  stage_t                r_q;
  logic                  r_orphan_q;        // its tracker freed, the lookup goes on for the line
  logic                  r_stashed_q;
  logic [STORED_W-1:0]   r_stash_q [SF_WAYS];
  stage_t                c_q;
  logic                  c_orphan_q;
  logic [STORED_W-1:0]   c_word_q [SF_WAYS];
  stage_t                m_q;
  logic                  m_orphan_q;
  mkc_hn_sf_entry_t      m_entry_q [SF_WAYS];
  way_mask_t             m_single_q;        // corrected ways that no queued write covers
  way_mask_t             m_double_q;
  way_mask_t             m_dirty_q;         // ways written since the merge
  logic [WAY_IDX_W-1:0]  m_pointer_q;
  decide_t               d_q;
  logic                  d_orphan_q;
  logic [EVICT_TRACKERS-1:0] evict_busy_q;
  logic [WAY_IDX_W-1:0]  victim_pointer_q [SF_SETS];
  logic [WAY_IDX_W-1:0]  pointer_next;      // the decide set's pointer after its victim
  logic [WAY_IDX_W-1:0]  m_pointer;
  mkc_hn_err_event_t     err_q [PL_ERR_PORTS];
  mkc_hn_err_event_t     err_d [PL_ERR_PORTS];
  logic [WAY_IDX_W-1:0]  c_single_way;
  logic [WAY_IDX_W-1:0]  c_double_way;

  // STAGE ADDRESSES
  set_t                  h_set;
  bank_t                 h_bank;
  bank_set_t             h_bank_set;
  set_t                  r_set;
  bank_t                 r_bank;
  bank_set_t             r_bank_set;
  set_t                  c_set;
  bank_t                 c_bank;
  bank_set_t             c_bank_set;
  set_t                  m_set;
  set_t                  d_set;
  bank_t                 d_bank;
  bank_set_t             d_bank_set;
  set_t                  write_set;
  bank_t                 write_bank;
  bank_set_t             write_bank_set;
  logic [STORED_TAG_W-1:0] write_tag;

  // HAZARD STAGE SIGNALS
  logic                  request_taken;
  hazard_item_t          h_cur;
  logic                  h_fire;
  logic                  h_live;
  logic                  h_hold;
  logic                  h_wait;
  logic                  pick_enable;
  logic                  pick_valid;
  flat_t                 pick_flat;
  mkc_hn_tracker_t       pick_id;
  mkc_hn_op_e            pick_op;
  mkc_hn_port_t          pick_port;
  mkc_line_addr_t        pick_line;
  logic                  pick_taken;
  logic [N-1:0]          busy_q;

  // BANK SIGNALS
  logic [SF_BANKS-1:0]   bank_full_q;
  logic [SF_BANKS-1:0]   bank_room_next;
  logic [STORED_W-1:0]   bank_word [SF_BANKS][SF_WAYS];
  way_mask_t             bank_forward_hit [SF_BANKS];
  mkc_hn_sf_entry_t      bank_forward_entry [SF_BANKS][SF_WAYS];
  logic                  write_taken;
  flat_t                 write_flat;
  mkc_hn_sf_entry_t      write_entry;

  // STAGE SIGNALS
  logic                  stall;
  logic [STORED_W-1:0]   r_word [SF_WAYS];
  mkc_hn_sf_entry_t      c_entry [SF_WAYS];
  way_mask_t             c_single;
  way_mask_t             c_double;
  way_mask_t             c_write_mask;
  mkc_hn_pl_match_t      m_match;
  decide_t               m_decide;
  way_mask_t             m_hold_mask;
  way_mask_t             m_record_mask;
  way_mask_t             m_write_mask;
  way_mask_t             m_exclude;
  way_mask_t             decide_ways;
  logic [2:0]            flight_valid;
  mkc_line_addr_t        flight_line [3];
  mkc_hn_sf_entry_t      m_hit_entry;
  logic                  m_allocate;
  mkc_hn_sf_entry_t      m_victim_entry;
  mkc_line_addr_t        m_victim_line;
  logic                  m_next_found;
  mkc_hn_way_t           m_next_way;
  mkc_hn_sf_entry_t      m_next_entry;
  mkc_line_addr_t        m_next_line;
  logic                  m_snoop_valid;
  mkc_chi_rxreq_e        m_snoop_kind;
  mkc_hn_presence_t      m_snoop_targets;
  logic                  m_snoop_exclusive;
  mkc_hn_way_t           m_correct_way;
  mkc_hn_sf_entry_t      m_correct_entry;

  // DECIDE SIGNALS
  logic                  d_orphan;
  logic                  d_allocate;
  logic                  d_done;
  logic                  d_line_record;
  logic                  evict_available;
  logic [EVICT_W-1:0]    evict_index;
  logic                  d_use_free;
  logic                  d_victim_entering; // a request enters the hazard stage on the victim line
  logic                  d_victim_found;
  mkc_hn_way_t           d_victim_way;
  mkc_hn_sf_entry_t      d_victim_entry;
  mkc_line_addr_t        d_victim_line;
  logic                  d_victim;
  logic                  d_give_up;
  logic                  d_needs_snoop;
  logic                  d_dropped;
  logic                  d_fire;
  logic                  d_evict;
  logic                  d_record;
  mkc_hn_way_t           d_way;

  // STAGE ADDRESSES
  assign h_set     = h_cur.line_addr[SET_BITS-1:0];
  assign h_bank    = h_set[SF_BANK_W-1:0];
  assign r_set     = r_q.item.line_addr[SET_BITS-1:0];
  assign r_bank    = r_set[SF_BANK_W-1:0];
  assign c_set     = c_q.item.line_addr[SET_BITS-1:0];
  assign c_bank    = c_set[SF_BANK_W-1:0];
  assign m_set     = m_q.item.line_addr[SET_BITS-1:0];
  assign d_set     = d_q.stage.item.line_addr[SET_BITS-1:0];
  assign d_bank    = d_set[SF_BANK_W-1:0];
  assign write_set = tk_pl_sf_write_q.line_addr[SET_BITS-1:0];
  assign write_bank = write_set[SF_BANK_W-1:0];
  assign write_tag = tk_pl_sf_write_q.line_addr[LINE_ADDR_W-1:SET_BITS];

  if (SET_BITS > SF_BANK_W) begin : g_bank_sets
    assign h_bank_set     = h_set[SET_BITS-1:SF_BANK_W];
    assign r_bank_set     = r_set[SET_BITS-1:SF_BANK_W];
    assign c_bank_set     = c_set[SET_BITS-1:SF_BANK_W];
    assign d_bank_set     = d_set[SET_BITS-1:SF_BANK_W];
    assign write_bank_set = write_set[SET_BITS-1:SF_BANK_W];
  end else begin : g_one_set
    assign h_bank_set     = '0;
    assign r_bank_set     = '0;
    assign c_bank_set     = '0;
    assign d_bank_set     = '0;
    assign write_bank_set = '0;
  end

  // CLEAR AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q     <= 1'b1;
      init_set_q        <= '0;
      pl_in_init_done_q <= 1'b0;
    end else if (init_active_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == bank_set_t'(BANK_SETS - 1)) begin
        init_active_q     <= 1'b0;
        pl_in_init_done_q <= 1'b1;
      end
    end
  end

  // HAZARD STAGE
  // A held item or a released waiter sits in h_q, and the ingress is not ready meanwhile.
  assign request_taken = in_pl_request_q.valid & pl_in_ready_q;

  always_comb begin
    if (h_q.valid) begin
      h_cur = h_q;
    end else begin
      h_cur = '{
          valid: request_taken,
          is_new: 1'b1,
          id: in_pl_request_q.id,
          flat: flat_of(in_pl_request_q.id),
          op: in_pl_request_q.op,
          port: in_pl_request_q.port,
          tag: in_pl_request_q.tag,
          line_addr: in_pl_request_q.line_addr
      };
    end
  end

  // The bank read is issued before the match is known, and a waiter's read is dropped.
  assign h_fire = h_cur.valid & ~init_active_q & ~stall & ~bank_full_q[h_bank];
  assign h_live = h_fire & ~tk_all_free[h_cur.flat] & (h_cur.is_new | busy_q[h_cur.flat]);
  assign h_hold = h_cur.valid & ~h_fire & ~tk_all_free[h_cur.flat]
                & (h_cur.is_new | busy_q[h_cur.flat]);

  assign pick_enable = ~init_active_q & ~(h_cur.valid & (stall | bank_full_q[h_bank]));
  assign pick_taken = pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_q           <= '0;
      pl_in_ready_q <= 1'b0;
    end else begin
      if (h_hold) begin
        h_q <= h_cur;
      end else if (pick_taken) begin
        h_q <= '{
            valid: 1'b1,
            is_new: 1'b0,
            id: pick_id,
            flat: pick_flat,
            op: pick_op,
            port: pick_port,
            tag: '0,
            line_addr: pick_line
        };
      end else begin
        h_q.valid <= 1'b0;
      end
      pl_in_ready_q <= ~init_active_q & ~h_hold & ~pick_taken;
    end
  end

  assign pl_tk_alloc = '{
          valid: h_live & h_cur.is_new,
          id: h_cur.id,
          op: h_cur.op,
          port: h_cur.port,
          tag: h_cur.tag,
          waiting: h_wait
      };

  // HAZARD CAM
  mkc_hn_hazard_cam #(
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS)
  ) u_cam (
    .clk           (clk),
    .rst_n         (rst_n),
    .h_live        (h_live),
    .h_new         (h_cur.is_new),
    .h_flat        (h_cur.flat),
    .h_line        (h_cur.line_addr),
    .h_op          (h_cur.op),
    .h_port        (h_cur.port),
    .h_wait        (h_wait),
    .c_capture     (~stall),
    .c_line        (c_q.item.line_addr),
    .m_hold_mask   (m_hold_mask),
    .m_record_mask (m_record_mask),
    .m_capture     (~stall),
    .m_valid       (m_q.item.valid),
    .m_line        (m_q.item.line_addr),
    .d_fire        (d_fire),
    .d_done        (d_done),
    .d_flat        (d_q.stage.flat),
    .d_give_up     (d_give_up),
    .d_record      (d_record),
    .d_line_record (d_line_record),
    .d_hold        (d_use_free | d_victim),
    .d_way         (d_way),
    .d_evict       (d_evict),
    .d_evict_flat  (flat_t'(EVICT_BASE) + flat_t'(evict_index)),
    .d_evict_line  (d_victim_line),
    .d_line        (d_q.stage.item.line_addr),
    .free          (tk_all_free),
    .write_valid   (write_taken),
    .write_flat    (write_flat),
    .write_freeing (~tk_pl_sf_write_q.entry_valid),
    .write_line    (tk_pl_sf_write_q.line_addr),
    .pick_enable   (pick_enable),
    .pick_valid    (pick_valid),
    .pick_flat     (pick_flat),
    .pick_id       (pick_id),
    .pick_op       (pick_op),
    .pick_port     (pick_port),
    .pick_line     (pick_line),
    .busy_q        (busy_q),
    .line_q        (pl_all_line_q)
  );

  // UPDATE WRITES
  assign write_taken = tk_pl_sf_write_q.valid & pl_tk_sf_write_ready_q;
  assign write_flat  = flat_of(tk_pl_sf_write_q.id);
  assign write_entry = tk_pl_sf_write_q.entry_valid ? '{
      valid: 1'b1,
      exclusive: tk_pl_sf_write_q.exclusive,
      presence: tk_pl_sf_write_q.presence & CPU_PORT_MASK,
      tag: SF_TAG_W'(write_tag)
  } : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_tk_sf_write_ready_q <= 1'b0;
    end else begin
      pl_tk_sf_write_ready_q <= ~init_active_q & (&bank_room_next);
    end
  end

  // BANKS
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    logic [1:0] bank_flight_valid;
    bank_set_t  bank_flight_set [2];

    assign bank_flight_valid[0] = r_q.item.valid && r_bank == bank_t'(b);
    assign bank_flight_valid[1] = c_q.item.valid && c_bank == bank_t'(b);
    assign bank_flight_set[0]   = r_bank_set;
    assign bank_flight_set[1]   = c_bank_set;

    mkc_hn_sf_bank #(
      .SF_SETS (SF_SETS),
      .SF_WAYS (SF_WAYS)
    ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (init_active_q),
      .init_set      (init_set_q),
      .lookup_valid  (h_fire && h_bank == bank_t'(b)),
      .lookup_set    (h_bank_set),
      .read_word     (bank_word[b]),
      .update_valid  (write_taken && write_bank == bank_t'(b)),
      .update_set    (write_bank_set),
      .update_way    (tk_pl_sf_write_q.way),
      .update_entry  (write_entry),
      .correct_valid (d_fire && d_q.match.corrected
                      && d_bank == bank_t'(b)),
      .correct_set   (d_bank_set),
      .correct_way   (d_q.correct_way),
      .correct_entry (d_q.correct_entry),
      .correct_taken (),
      .flight_valid  (bank_flight_valid),
      .flight_set    (bank_flight_set),
      .forward_set   (c_bank_set),
      .forward_hit   (bank_forward_hit[b]),
      .forward_entry (bank_forward_entry[b]),
      .full_q        (bank_full_q[b]),
      .room_next     (bank_room_next[b])
    );
  end

  // READ STAGE
  // The read data is registered as it leaves the RAM. A stall keeps it in the stash, because
  // the macro output is only defined in the cycle after the read.
  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      r_word[w] = bank_word[r_bank][w];
    end
  end

  // An item whose tracker frees stays in the stages as an orphan. Its line keeps counting as
  // in flight, and its decide gives the line's way record to the waiters behind it, which
  // would otherwise have no record until their own lookup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q         <= '0;
      r_orphan_q  <= 1'b0;
      r_stashed_q <= 1'b0;
      c_q         <= '0;
      c_orphan_q  <= 1'b0;
    end else if (!stall) begin
      r_q                     <= '{
          item: '{
              valid: h_live & ~h_wait,
              id: h_cur.id,
              op: h_cur.op,
              port: h_cur.port,
              line_addr: h_cur.line_addr,
              reentry: ~h_cur.is_new
          },
          flat: h_cur.flat
      };
      r_orphan_q              <= 1'b0;
      r_stashed_q             <= 1'b0;
      c_q                     <= r_q;
      c_orphan_q              <= r_orphan_q | tk_all_free[r_q.flat];
    end else begin
      r_orphan_q <= r_orphan_q | tk_all_free[r_q.flat];
      c_orphan_q <= c_orphan_q | tk_all_free[c_q.flat];
      if (r_q.item.valid) begin
        r_stashed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (!stall) begin
        c_word_q[w] <= r_stashed_q ? r_stash_q[w] : r_word[w];
      end else if (r_q.item.valid && !r_stashed_q) begin
        r_stash_q[w] <= r_word[w];
      end
    end
  end

  // CORRECT STAGE
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_correct
    logic [63:0]      corrected;
    stored_entry_t    stored;
    logic             single;
    logic             double;
    logic             pad_error;
    logic             forward;
    mkc_hn_sf_entry_t forward_entry;

    mkc_secded_dec u_decode (
      .data_i   (64'(c_word_q[w][DATA_BITS-1:0])),
      .check_i  (c_word_q[w][STORED_W-1:DATA_BITS]),
      .data_o   (corrected),
      .single_o (single),
      .double_o (double)
    );

    assign stored        = stored_entry_t'(corrected[DATA_BITS-1:0]);
    assign forward       = bank_forward_hit[c_bank][w];
    assign forward_entry = bank_forward_entry[c_bank][w];

    // A queued write is younger than the RAM, and a double-bit error reads as invalid.
    always_comb begin
      if (forward) begin
        c_entry[w] = forward_entry;
      end else if (double || (single && pad_error)) begin
        c_entry[w] = '0;
      end else begin
        c_entry[w] = '{
            valid: stored.valid,
            exclusive: stored.exclusive,
            presence: stored.presence,
            tag: SF_TAG_W'(stored.tag)
        };
      end
    end

    // The pad bits are never stored, so a correction that lands there means more than one
    // stored bit flipped.
    assign pad_error   = |corrected[63:DATA_BITS];
    assign c_single[w] = single & ~pad_error & ~forward;
    assign c_double[w] = (double | (single & pad_error)) & ~forward;
  end

  // Writes taken while an item is between its merge and its decision are not in its ways.
  always_comb begin
    c_write_mask = '0;
    m_write_mask = '0;
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (write_taken && tk_pl_sf_write_q.way == mkc_hn_way_t'(w)) begin
        c_write_mask[w] = (write_set == c_set);
        m_write_mask[w] = (write_set == m_set);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_q         <= '0;
      m_orphan_q  <= 1'b0;
      m_single_q  <= '0;
      m_double_q  <= '0;
      m_dirty_q   <= '0;
      m_pointer_q <= '0;
    end else if (!stall) begin
      m_q                   <= c_q;
      m_orphan_q            <= c_orphan_q | tk_all_free[c_q.flat];
      m_single_q            <= c_single;
      m_double_q            <= c_double;
      m_dirty_q             <= c_write_mask;
      m_pointer_q           <= (d_evict && d_set == c_set) ? pointer_next
                                                           : victim_pointer_q[c_set];
    end else begin
      m_orphan_q <= m_orphan_q | tk_all_free[m_q.flat];
      m_dirty_q  <= m_dirty_q | m_write_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (!stall) begin
        m_entry_q[w] <= c_entry[w];
      end
    end
  end

  // CORRECTION EVENTS
  // One record per lookup and kind, naming the lowest bad way.
  mkc_find_first #(
    .N(SF_WAYS)
  ) u_single_way (
    .req_i    (c_single),
    .valid_o  (),
    .onehot_o (),
    .index_o  (c_single_way)
  );

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_double_way (
    .req_i    (c_double),
    .valid_o  (),
    .onehot_o (),
    .index_o  (c_double_way)
  );

  always_comb begin
    for (int unsigned k = 0; k < PL_ERR_PORTS; k++) begin
      err_d[k]              = '0;
      err_d[k].kind         = (k == 0) ? EVT_SF_SEC : ERR_SF_DED;
      err_d[k].valid        = ~stall & c_q.item.valid & ~c_orphan_q
                            & ((k == 0) ? |c_single : |c_double);
      err_d[k].from_tracker = 1'b1;
      err_d[k].port         = c_q.item.port;
      err_d[k].id_valid     = 1'b1;
      err_d[k].id           = c_q.item.id;
      err_d[k].line_valid   = 1'b1;
      err_d[k].line_addr    = c_q.item.line_addr;
      err_d[k].set_valid    = 1'b1;
      err_d[k].set          = mkc_hn_set_t'(c_set);
      err_d[k].way          = (k == 0) ? mkc_hn_way_t'(c_single_way) : mkc_hn_way_t'(c_double_way);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < PL_ERR_PORTS; k++) begin
        err_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < PL_ERR_PORTS; k++) begin
        err_q[k] <= err_d[k];
      end
    end
  end

  assign pl_rg_err = err_q;

  // COMPARE STAGE
  // The way an item ahead in decide takes this cycle is not free to the item behind.
  always_comb begin
    decide_ways = '0;
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (d_q.stage.item.valid && d_set == m_set && d_record && d_way == mkc_hn_way_t'(w)) begin
        decide_ways[w] = 1'b1;
      end
    end
  end

  // A victim taken ahead in decide moves the pointer this item read.
  assign m_pointer = (d_q.stage.item.valid && d_victim && d_set == m_set) ? pointer_next
                                                                          : m_pointer_q;

  assign m_exclude = m_hold_mask | m_record_mask | m_dirty_q
                   | decide_ways;
  assign flight_valid = {c_q.item.valid, r_q.item.valid, h_cur.valid};
  assign flight_line[0] = h_cur.line_addr;
  assign flight_line[1] = r_q.item.line_addr;
  assign flight_line[2] = c_q.item.line_addr;

  mkc_hn_sf_compare #(
    .NUM_CPU_PORTS (NUM_CPU_PORTS),
    .SF_SETS       (SF_SETS),
    .SF_WAYS       (SF_WAYS)
  ) u_compare (
    .m_line          (m_q.item.line_addr),
    .m_op            (m_q.item.op),
    .m_port          (m_q.item.port),
    .m_entry         (m_entry_q),
    .m_single        (m_single_q),
    .m_double        (m_double_q),
    .m_pointer       (m_pointer),
    .m_exclude       (m_exclude),
    .flight_valid    (flight_valid),
    .flight_line     (flight_line),
    .match           (m_match),
    .hit_entry       (m_hit_entry),
    .allocate        (m_allocate),
    .victim_entry    (m_victim_entry),
    .victim_line     (m_victim_line),
    .next_found      (m_next_found),
    .next_way        (m_next_way),
    .next_entry      (m_next_entry),
    .next_line       (m_next_line),
    .snoop_valid     (m_snoop_valid),
    .snoop_kind      (m_snoop_kind),
    .snoop_targets   (m_snoop_targets),
    .snoop_exclusive (m_snoop_exclusive),
    .correct_way     (m_correct_way),
    .correct_entry   (m_correct_entry)
  );

  assign m_decide = '{
          stage: m_q,
          match: m_match,
          hit_entry: m_hit_entry,
          allocate: m_allocate,
          victim_entry: m_victim_entry,
          victim_line: m_victim_line,
          next_found: m_next_found,
          next_way: m_next_way,
          next_entry: m_next_entry,
          next_line: m_next_line,
          snoop_valid: m_snoop_valid,
          snoop_kind: m_snoop_kind,
          snoop_targets: m_snoop_targets,
          snoop_exclusive: m_snoop_exclusive,
          correct_way: m_correct_way,
          correct_entry: m_correct_entry
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_q        <= '0;
      d_orphan_q <= 1'b0;
    end else if (!stall) begin
      d_q        <= m_decide;
      d_orphan_q <= m_orphan_q | tk_all_free[m_q.flat];
    end else begin
      d_orphan_q <= d_orphan_q | tk_all_free[d_q.stage.flat];
    end
  end

  // DECIDE STAGE
  mkc_find_first #(
    .N(EVICT_TRACKERS)
  ) u_evict_pick (
    .req_i    (~evict_busy_q),
    .valid_o  (evict_available),
    .onehot_o (),
    .index_o  (evict_index)
  );

  // VICTIM OF THE DECIDE CYCLE
  // A request entering the hazard stage now is not in the compare stage's in-flight test, so
  // its line is compared with the victim here. Only one way can hold that line, so the next
  // candidate is free of it.
  assign d_victim_entering = h_cur.valid & (h_cur.line_addr == d_q.victim_line);
  assign d_victim_found    = d_victim_entering ? d_q.next_found : d_q.match.victim_found;
  assign d_victim_way      = d_victim_entering ? d_q.next_way : d_q.match.victim_way;
  assign d_victim_entry    = d_victim_entering ? d_q.next_entry : d_q.victim_entry;
  assign d_victim_line     = d_victim_entering ? d_q.next_line : d_q.victim_line;

  // A bridge request that reaches decide while the link is down was abandoned before its
  // lookup, so it snoops nothing, takes no way and leaves the filter as it is.
  assign d_dropped     = in_all_link_down & (d_q.stage.item.port == IO_PORT);

  // An orphan takes no way, snoops nothing and only records the way its line was found in.
  assign d_orphan      = d_orphan_q | tk_all_free[d_q.stage.flat];
  assign d_allocate    = d_q.allocate & ~d_orphan_q & ~d_dropped;
  assign d_use_free    = d_allocate & d_q.match.free_found;
  assign d_victim      = d_allocate & ~d_q.match.free_found & d_victim_found
                       & evict_available;
  assign d_give_up     = d_allocate & ~d_use_free & ~d_victim;
  assign d_needs_snoop = (d_q.snoop_valid & ~d_orphan_q)
                       | (d_victim & (d_victim_entry.presence != '0));
  assign stall         = d_q.stage.item.valid & ~d_dropped & d_needs_snoop & ~sn_pl_ready_q;
  assign d_done        = d_q.stage.item.valid & ~stall;
  assign d_fire        = d_done & ~d_dropped & ~d_orphan;
  assign d_evict       = d_fire & d_victim;
  assign d_record      = ~d_give_up & (d_q.match.hit | d_use_free | d_victim);
  assign d_line_record = d_orphan ? d_q.match.hit : d_record;

  always_comb begin
    if (d_q.match.hit) begin
      d_way = d_q.match.hit_way;
    end else if (d_use_free) begin
      d_way = d_q.match.free_way;
    end else begin
      d_way = d_victim_way;
    end
  end

  assign pl_tk_load = '{
          valid: d_fire & ~d_give_up,
          id: d_q.stage.item.id,
          hit: d_q.match.hit,
          way: d_way,
          entry: d_q.match.hit ? d_q.hit_entry : '0,
          victim: d_victim,
          evict_index: mkc_hn_index_t'(evict_index),
          victim_entry: d_victim ? d_victim_entry : '0
      };

  always_comb begin
    pl_sn_snoop = '0;
    if (d_evict && d_victim_entry.presence != '0) begin
      pl_sn_snoop = '{
          valid: 1'b1,
          kind: CHI_SNP_UNIQUE,
          id: '{kind: HN_KIND_EVICT, index: mkc_hn_index_t'(evict_index)},
          targets: d_victim_entry.presence,
          exclusive: d_victim_entry.exclusive,
          line_addr: d_victim_line
      };
    end else if (d_fire && d_q.snoop_valid) begin
      pl_sn_snoop = '{
          valid: 1'b1,
          kind: d_q.snoop_kind,
          id: d_q.stage.item.id,
          targets: d_q.snoop_targets,
          exclusive: d_q.snoop_exclusive,
          line_addr: d_q.stage.item.line_addr
      };
    end
  end

  // EVICTION TRACKERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_busy_q <= '0;
    end else begin
      for (int unsigned i = 0; i < EVICT_TRACKERS; i++) begin
        if (tk_all_free[EVICT_BASE+i]) begin
          evict_busy_q[i] <= 1'b0;
        end else if (d_evict && evict_index == EVICT_W'(i)) begin
          evict_busy_q[i] <= 1'b1;
        end
      end
    end
  end

  // VICTIM POINTERS
  // Each set's pointer moves past its last victim, which approximates least recently allocated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SF_SETS; s++) begin
        victim_pointer_q[s] <= '0;
      end
    end else if (d_evict) begin
      victim_pointer_q[d_set] <= pointer_next;
    end
  end

  assign pointer_next = (d_victim_way == mkc_hn_way_t'(SF_WAYS - 1)) ? '0
                      : WAY_IDX_W'(d_victim_way) + 1'b1;

endmodule
