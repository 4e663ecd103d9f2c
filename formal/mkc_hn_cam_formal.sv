// Formal harness for the home's hazard CAM with models of the pipeline stages and trackers.
module mkc_hn_cam_formal
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned HOME_TRACKERS     = 2,
  parameter int unsigned IO_WRITE_TRACKERS = 1,
  parameter int unsigned SF_SETS           = 4,
  parameter int unsigned SF_WAYS           = 2,
  parameter int unsigned LINES             = 12,    // lines 0 to LINES-1 are used
  parameter bit          FILTER_MODEL      = 1'b0,  // decide takes the lookup of a filter model
  localparam int unsigned EVICT_TRACKERS   = 1,     // the model has one eviction tracker
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned FLAT_W           = $clog2(NUM_TRACKERS)
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // INGRESS
  input  logic                    request_valid,
  input  logic [FLAT_W-1:0]       request_flat,
  input  mkc_line_addr_t          request_line,
  input  mkc_hn_op_e              request_op,
  input  mkc_hn_port_t            request_port,

  // PIPELINE
  input  logic                    stall,         // decide waits for the snoop unit
  input  logic                    bank_full,     // hazard stage waits for its bank
  input  logic                    dropped,       // bridge item at decide while the link is down
  input  logic                    needs_way,     // the decide item's opcode allocates on a miss
  input  logic                    hit,
  input  mkc_hn_way_t             hit_way,
  input  logic                    free_found,
  input  mkc_hn_way_t             free_way,
  input  logic                    victim_found,
  input  mkc_hn_way_t             victim_way,
  input  mkc_line_addr_t          victim_line,
  input  logic [SF_WAY_W-1:0]     pointer,       // the set's victim pointer

  // TRACKERS
  input  logic [NUM_TRACKERS-1:0] free,
  input  logic                    write_valid,
  input  logic [FLAT_W-1:0]       write_flat,
  input  logic                    write_freeing
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned NEW_TRACKERS = HOME_TRACKERS + IO_WRITE_TRACKERS;
  localparam int unsigned EVICT_BASE = NEW_TRACKERS;
  localparam int unsigned SET_BITS = $clog2(SF_SETS);

  typedef logic [FLAT_W-1:0] flat_t;

  typedef struct packed {
    logic           valid;
    logic           is_new;
    flat_t          flat;
    mkc_hn_op_e     op;
    mkc_hn_port_t   port;
    mkc_line_addr_t line;
  } hazard_item_t;

  typedef struct packed {
    logic           valid;
    logic           orphan;
    flat_t          flat;
    mkc_hn_op_e     op;
    mkc_line_addr_t line;
  } stage_item_t;

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // HAZARD STAGE
  hazard_item_t h_q;
  hazard_item_t h_cur;
  logic         ready_q;
  logic         h_fire;
  logic         h_live;
  logic         h_hold;
  logic         h_wait;
  logic         pick_enable;
  logic         pick_valid;
  flat_t        pick_flat;
  mkc_hn_op_e   pick_op;
  mkc_hn_port_t pick_port;
  mkc_line_addr_t pick_line;
  logic [N-1:0] busy_q;
  mkc_line_addr_t line_q [N];

  always_comb begin
    if (h_q.valid) begin
      h_cur = h_q;
    end else begin
      h_cur = '{
          valid: request_valid & ready_q,
          is_new: 1'b1,
          flat: request_flat,
          op: request_op,
          port: request_port,
          line: request_line
      };
    end
  end

  assign h_fire      = h_cur.valid & ~stall & ~bank_full;
  assign h_live      = h_fire & ~free[h_cur.flat] & (h_cur.is_new | busy_q[h_cur.flat]);
  assign h_hold      = h_cur.valid & ~h_fire & ~free[h_cur.flat]
                     & (h_cur.is_new | busy_q[h_cur.flat]);
  assign pick_enable = ~(h_cur.valid & (stall | bank_full));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_q     <= '0;
      ready_q <= 1'b0;
    end else begin
      if (h_hold) begin
        h_q <= h_cur;
      end else if (pick_valid) begin
        h_q <= '{
            valid: 1'b1,
            is_new: 1'b0,
            flat: pick_flat,
            op: pick_op,
            port: pick_port,
            line: pick_line
        };
      end else begin
        h_q.valid <= 1'b0;
      end
      ready_q <= ~h_hold & ~pick_valid;
    end
  end

  // READ, CORRECT, COMPARE AND DECIDE STAGES
  stage_item_t r_q;
  stage_item_t c_q;
  stage_item_t m_q;
  stage_item_t d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q <= '0;
      c_q <= '0;
      m_q <= '0;
      d_q <= '0;
    end else if (!stall) begin
      r_q <= '{
          valid: h_live & ~h_wait,
          orphan: 1'b0,
          flat: h_cur.flat,
          op: h_cur.op,
          line: h_cur.line
      };
      c_q <= r_q;
      m_q <= c_q;
      d_q <= m_q;
      c_q.orphan <= r_q.orphan | free[r_q.flat];
      m_q.orphan <= c_q.orphan | free[c_q.flat];
      d_q.orphan <= m_q.orphan | free[m_q.flat];
    end else begin
      r_q.orphan <= r_q.orphan | free[r_q.flat];
      c_q.orphan <= c_q.orphan | free[c_q.flat];
      m_q.orphan <= m_q.orphan | free[m_q.flat];
      d_q.orphan <= d_q.orphan | free[d_q.flat];
    end
  end

  // DECIDE
  // The lookup result is either free, or taken from the filter model below.
  mkc_hn_pl_match_t dec_match;
  logic             dec_allocate;
  mkc_line_addr_t   dec_victim_line;
  logic        evict_busy_q;
  logic        d_orphan;
  logic        d_allocate;
  logic        d_use_free;
  logic        d_victim;
  logic        d_give_up;
  logic        d_done;
  logic        d_fire;
  logic        d_evict;
  logic        d_record;
  logic        d_line_record;
  mkc_hn_way_t d_way;

  assign d_orphan      = d_q.orphan | free[d_q.flat];
  assign d_allocate    = dec_allocate & ~d_q.orphan & ~dropped;
  assign d_use_free    = d_allocate & dec_match.free_found;
  assign d_victim      = d_allocate & ~dec_match.free_found & dec_match.victim_found & ~evict_busy_q;
  assign d_give_up     = d_allocate & ~d_use_free & ~d_victim;
  assign d_done        = d_q.valid & ~stall;
  assign d_fire        = d_done & ~dropped & ~d_orphan;
  assign d_evict       = d_fire & d_victim;
  assign d_record      = ~d_give_up & (dec_match.hit | d_use_free | d_victim);
  assign d_line_record = d_orphan ? dec_match.hit : d_record;

  always_comb begin
    if (dec_match.hit) begin
      d_way = dec_match.hit_way;
    end else if (d_use_free) begin
      d_way = dec_match.free_way;
    end else begin
      d_way = dec_match.victim_way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_busy_q <= 1'b0;
    end else if (free[EVICT_BASE]) begin
      evict_busy_q <= 1'b0;
    end else if (d_evict) begin
      evict_busy_q <= 1'b1;
    end
  end

  // DUT
  logic [SF_WAYS-1:0] m_hold_mask;
  logic [SF_WAYS-1:0] m_record_mask;
  mkc_hn_tracker_t    pick_id;

  mkc_hn_hazard_cam #(
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .h_live        (h_live),
    .h_new         (h_cur.is_new),
    .h_flat        (h_cur.flat),
    .h_line        (h_cur.line),
    .h_op          (h_cur.op),
    .h_port        (h_cur.port),
    .h_wait        (h_wait),
    .c_capture     (~stall),
    .c_line        (c_q.line),
    .m_hold_mask   (m_hold_mask),
    .m_record_mask (m_record_mask),
    .m_capture     (~stall),
    .m_valid       (m_q.valid),
    .m_line        (m_q.line),
    .d_fire        (d_fire),
    .d_done        (d_done),
    .d_flat        (d_q.flat),
    .d_give_up     (d_give_up),
    .d_record      (d_record),
    .d_line_record (d_line_record),
    .d_hold        (d_use_free | d_victim),
    .d_way         (d_way),
    .d_evict       (d_evict),
    .d_evict_flat  (flat_t'(EVICT_BASE)),
    .d_evict_line  (dec_victim_line),
    .d_line        (d_q.line),
    .free          (free),
    .write_valid   (write_valid),
    .write_flat    (write_flat),
    .write_freeing (write_freeing),
    .write_line    (line_q[write_flat]),
    .pick_enable   (pick_enable),
    .pick_valid    (pick_valid),
    .pick_flat     (pick_flat),
    .pick_id       (pick_id),
    .pick_op       (pick_op),
    .pick_port     (pick_port),
    .pick_line     (pick_line),
    .busy_q        (busy_q),
    .line_q        (line_q)
  );

  // ENTRY FIELDS
  logic [N-1:0] waiting;
  logic [N-1:0] pending;
  logic [N-1:0] parked;
  logic [N-1:0] tail;
  flat_t        pred [N];
  logic [N-1:0] member;       // counts in its line's chain
  logic [N-1:0] holder;
  logic [N-1:0] successor;    // some waiter names it as predecessor
  logic [N-1:0] leads;        // following predecessors reaches a holder

  for (genvar e = 0; e < N; e++) begin : g_entry
    assign waiting[e] = u_dut.entry_q[e].waiting;
    assign pending[e] = u_dut.entry_q[e].pending;
    assign parked[e]  = u_dut.entry_q[e].parked;
    assign tail[e]    = u_dut.entry_q[e].tail;
    assign pred[e]    = u_dut.entry_q[e].pred;
    assign member[e]  = busy_q[e];
    assign holder[e]  = member[e] & ~waiting[e];
  end

  always_comb begin
    successor = '0;
    for (int unsigned e = 0; e < N; e++) begin
      if (busy_q[e] && waiting[e]) begin
        successor[pred[e]] = 1'b1;
      end
    end
  end

  always_comb begin
    leads = holder;
    for (int unsigned step = 1; step < N; step++) begin
      for (int unsigned e = 0; e < N; e++) begin
        leads[e] = holder[e] | (busy_q[e] & waiting[e] & leads[pred[e]]);
      end
    end
  end

  // ENVIRONMENT
  // The victim line has no transaction other than one freeing now, and no item in the stages
  // ahead of decide. That is the victim rule, which the filter model checks.
  logic victim_line_busy;

  always_comb begin
    victim_line_busy = 1'b0;
    for (int unsigned e = 0; e < N; e++) begin
      victim_line_busy |= busy_q[e] & ~free[e] & (line_q[e] == dec_victim_line);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (request_valid) begin
        assume (32'(request_flat) < NEW_TRACKERS);
        assume (!busy_q[request_flat]);
        assume (request_line < LINES);
      end
      assume ((free & ~busy_q) == '0);
      assume ($countones(free & waiting) <= 1);
      if (write_valid) begin
        assume (busy_q[write_flat]);
      end
      if (stall) begin
        assume (d_q.valid && !dropped);
      end
    end
  end

  if (!FILTER_MODEL) begin : g_free_lookup
    assign dec_match = '{
        hit: hit,
        hit_way: hit_way,
        free_found: free_found,
        free_way: free_way,
        victim_found: victim_found,
        victim_way: victim_way,
        corrected: 1'b0,
        uncorrectable: 1'b0
    };
    assign dec_allocate    = needs_way & ~hit;
    assign dec_victim_line = victim_line;

    always_comb begin
      if (rst_n) begin
        assume (32'(hit_way) < SF_WAYS);
        assume (32'(free_way) < SF_WAYS);
        assume (32'(victim_way) < SF_WAYS);
        if (d_evict) begin
          assume (victim_line < LINES);
          assume (victim_line[SET_BITS-1:0] == d_q.line[SET_BITS-1:0]);
          assume (victim_line != d_q.line);
          assume (!victim_line_busy);
          assume (!(h_cur.valid && h_cur.line == victim_line));
          assume (!(r_q.valid && r_q.line == victim_line));
          assume (!(c_q.valid && c_q.line == victim_line));
          assume (!(m_q.valid && m_q.line == victim_line));
        end
      end
    end
  end else begin : g_filter
    // FILTER MODEL
    // Queued writes are forwarded to a lookup, so the model holds the filter with every taken
    // write applied. A tracker makes at most one write, to the way its line was found in or
    // given at decide.
    typedef logic [SET_BITS-1:0] set_t;

    logic [SF_WAYS-1:0] filter_valid_q [SF_SETS];
    mkc_line_addr_t     filter_line_q [SF_SETS][SF_WAYS];
    logic [N-1:0]       loaded_q;
    mkc_hn_way_t        loaded_way_q [N];
    logic [N-1:0]       evict_wait_q;      // the victim's requester waits for the invalidation
    logic               evict_written_q;
    set_t               c_set;
    set_t               m_set;
    set_t               d_set;
    set_t               write_set;
    mkc_hn_way_t        write_way;
    mkc_hn_sf_entry_t   c_entry [SF_WAYS];
    mkc_hn_sf_entry_t   m_entry_q [SF_WAYS];
    logic [SF_WAYS-1:0] c_write_mask;
    logic [SF_WAYS-1:0] m_write_mask;
    logic [SF_WAYS-1:0] m_dirty_q;
    logic [SF_WAYS-1:0] decide_ways;
    logic [SF_WAYS-1:0] m_exclude;
    mkc_line_addr_t     flight_line [3];
    mkc_hn_pl_match_t   m_match;
    logic               m_allocate;
    mkc_line_addr_t     m_victim_line;
    logic               m_next_found;
    mkc_hn_way_t        m_next_way;
    mkc_line_addr_t     m_next_line;
    mkc_hn_pl_match_t   d_match_q;
    logic               d_allocate_q;
    mkc_line_addr_t     d_victim_line_q;
    logic               d_next_found_q;
    mkc_hn_way_t        d_next_way_q;
    mkc_line_addr_t     d_next_line_q;
    logic               d_victim_entering;

    assign c_set     = c_q.line[SET_BITS-1:0];
    assign m_set     = m_q.line[SET_BITS-1:0];
    assign d_set     = d_q.line[SET_BITS-1:0];
    assign write_set = line_q[write_flat][SET_BITS-1:0];
    assign write_way = loaded_way_q[write_flat];

    always_comb begin
      for (int unsigned w = 0; w < SF_WAYS; w++) begin
        c_entry[w] = '{
            valid: filter_valid_q[c_set][w],
            exclusive: 1'b0,
            presence: '0,
            tag: SF_TAG_W'(filter_line_q[c_set][w] >> SET_BITS)
        };
        c_write_mask[w] = write_valid & (write_way == mkc_hn_way_t'(w)) & (write_set == c_set);
        m_write_mask[w] = write_valid & (write_way == mkc_hn_way_t'(w)) & (write_set == m_set);
        decide_ways[w]  = d_q.valid & (d_set == m_set) & d_record & (d_way == mkc_hn_way_t'(w));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned s = 0; s < SF_SETS; s++) begin
          filter_valid_q[s] <= '0;
        end
      end else if (write_valid) begin
        filter_valid_q[write_set][write_way] <= ~write_freeing;
      end
    end

    always_ff @(posedge clk) begin
      if (write_valid) begin
        filter_line_q[write_set][write_way] <= line_q[write_flat];
      end
    end

    // LOOKUP
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m_dirty_q       <= '0;
        d_match_q       <= '0;
        d_allocate_q    <= 1'b0;
        d_victim_line_q <= '0;
        d_next_found_q  <= 1'b0;
        d_next_way_q    <= '0;
        d_next_line_q   <= '0;
      end else if (!stall) begin
        m_dirty_q       <= c_write_mask;
        d_match_q       <= m_match;
        d_allocate_q    <= m_allocate;
        d_victim_line_q <= m_victim_line;
        d_next_found_q  <= m_next_found;
        d_next_way_q    <= m_next_way;
        d_next_line_q   <= m_next_line;
      end else begin
        m_dirty_q <= m_dirty_q | m_write_mask;
      end
    end

    always_ff @(posedge clk) begin
      if (!stall) begin
        m_entry_q <= c_entry;
      end
    end

    assign m_exclude      = m_hold_mask | m_record_mask | m_dirty_q | decide_ways;
    assign flight_line[0] = h_cur.line;
    assign flight_line[1] = r_q.line;
    assign flight_line[2] = c_q.line;

    mkc_hn_sf_compare #(
      .NUM_CPU_PORTS (4),
      .SF_SETS       (SF_SETS),
      .SF_WAYS       (SF_WAYS)
    ) u_compare (
      .m_line          (m_q.line),
      .m_op            (m_q.op),
      .m_port          ('0),
      .m_entry         (m_entry_q),
      .m_single        ('0),
      .m_double        ('0),
      .m_pointer       (pointer),
      .m_exclude       (m_exclude),
      .flight_valid    ({c_q.valid, r_q.valid, h_cur.valid}),
      .flight_line     (flight_line),
      .match           (m_match),
      .hit_entry       (),
      .allocate        (m_allocate),
      .victim_entry    (),
      .victim_line     (m_victim_line),
      .next_found      (m_next_found),
      .next_way        (m_next_way),
      .next_entry      (),
      .next_line       (m_next_line),
      .snoop_valid     (),
      .snoop_kind      (),
      .snoop_targets   (),
      .snoop_exclusive (),
      .correct_way     (),
      .correct_entry   ()
    );

    // A request entering the hazard stage on the victim line sends decide to the next
    // candidate, as in the pipeline.
    assign d_victim_entering = h_cur.valid & (h_cur.line == d_victim_line_q);

    always_comb begin
      dec_match = d_match_q;
      if (d_victim_entering) begin
        dec_match.victim_found = d_next_found_q;
        dec_match.victim_way   = d_next_way_q;
      end
    end

    assign dec_allocate    = d_allocate_q;
    assign dec_victim_line = d_victim_entering ? d_next_line_q : d_victim_line_q;

    // TRACKER LOADS
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_q        <= '0;
        evict_wait_q    <= '0;
        evict_written_q <= 1'b0;
      end else begin
        if (d_fire && d_record) begin
          loaded_q[d_q.flat]     <= 1'b1;
          evict_wait_q[d_q.flat] <= d_evict;
        end
        if (d_evict) begin
          loaded_q[EVICT_BASE] <= 1'b1;
          evict_written_q      <= 1'b0;
        end
        if (write_valid) begin
          loaded_q[write_flat] <= 1'b0;
        end
        if (write_valid && 32'(write_flat) == EVICT_BASE) begin
          evict_wait_q    <= '0;
          evict_written_q <= 1'b1;
        end
        for (int unsigned e = 0; e < N; e++) begin
          if (free[e] || (h_live && h_cur.is_new && h_cur.flat == flat_t'(e))) begin
            loaded_q[e]     <= 1'b0;
            evict_wait_q[e] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (d_fire && d_record) begin
        loaded_way_q[d_q.flat] <= d_way;
      end
      if (d_evict) begin
        loaded_way_q[EVICT_BASE] <= d_way;
      end
    end

    // The eviction tracker writes its way invalid before it frees, and the requester writes
    // nothing until then. Only requests of CPU ports allocate, and those are never abandoned,
    // so the requester does not free meanwhile either.
    always_comb begin
      if (rst_n) begin
        assume (32'(pointer) < SF_WAYS);
        assume ((free & evict_wait_q) == '0);
        if (write_valid) begin
          assume (loaded_q[write_flat]);
          assume (!evict_wait_q[write_flat]);
          if (32'(write_flat) == EVICT_BASE) begin
            assume (write_freeing);
          end
        end
        if (free[EVICT_BASE]) begin
          assume (evict_written_q);
        end
      end
    end

    // VICTIMS
    // No way the compare stage may take as a victim has a transaction on its line, and no way
    // it may take as free is held. The item's own line is its hit, never a victim.
    logic [SF_WAYS-1:0] candidate_busy;
    logic [SF_WAYS-1:0] free_held;
    mkc_line_addr_t     way_line [SF_WAYS];

    always_comb begin
      for (int unsigned w = 0; w < SF_WAYS; w++) begin
        way_line[w]       = {m_entry_q[w].tag[LINE_ADDR_W-SET_BITS-1:0], m_set};
        candidate_busy[w] = 1'b0;
        free_held[w]      = 1'b0;
        for (int unsigned e = 0; e < N; e++) begin
          candidate_busy[w] |= busy_q[e] & ~free[e] & (line_q[e] == way_line[w])
                             & (way_line[w] != m_q.line);
          free_held[w] |= busy_q[e] & ~free[e] & u_dut.entry_q[e].hold
                        & (u_dut.entry_q[e].way == mkc_hn_way_t'(w))
                        & (line_q[e][SET_BITS-1:0] == m_set);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (m_q.valid && !m_q.orphan && !free[m_q.flat]) begin
          assert ((u_compare.candidate & candidate_busy) == '0);
          assert ((u_compare.free & free_held) == '0);
        end
        if (d_evict) begin
          assert (!victim_line_busy);
          assert (!(h_cur.valid && h_cur.line == dec_victim_line));
        end
      end
    end

    // Victims next to waiters and released waiters, the decide-cycle fallback and a give-up
    // for want of a next candidate are reached.
    logic set_waited;   // a line of the decide item's set has a waiter
    logic set_released; // or a released waiter that has not re-entered

    always_comb begin
      set_waited   = 1'b0;
      set_released = 1'b0;
      for (int unsigned e = 0; e < N; e++) begin
        set_waited |= busy_q[e] & waiting[e] & (line_q[e][SET_BITS-1:0] == d_set);
        set_released |= busy_q[e] & pending[e] & (line_q[e][SET_BITS-1:0] == d_set);
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (d_evict);
        cover (d_evict && set_waited);
        cover (d_evict && set_released);
        cover (d_evict && d_victim_entering);
        cover (d_fire && d_give_up && d_victim_entering && !d_next_found_q);
      end
    end
  end

  // MODEL AGREEMENT
  // An item in the stages or the hazard register is its entry's holder, and neither pending
  // nor waiting.
  stage_item_t stages [4];
  logic [N-1:0] staged;       // entries with an item in the stages or the hazard register
  logic [N-1:0] staged_twice;

  assign stages[0] = r_q;
  assign stages[1] = c_q;
  assign stages[2] = m_q;
  assign stages[3] = d_q;

  always_comb begin
    staged       = '0;
    staged_twice = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (stages[s].valid && !stages[s].orphan) begin
        staged_twice[stages[s].flat] |= staged[stages[s].flat];
        staged[stages[s].flat] = 1'b1;
      end
    end
    if (h_q.valid && !h_q.is_new && busy_q[h_q.flat]) begin
      staged_twice[h_q.flat] |= staged[h_q.flat];
      staged[h_q.flat] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(ready_q && h_q.valid));
      assert (evict_busy_q == busy_q[EVICT_BASE]);
      assert (staged_twice == '0);
      assert ((staged & (waiting | pending | parked)) == '0);
      assert ((busy_q & waiting & (pending | parked)) == '0);
      assert ((busy_q & parked & pending) == '0);
      assert (!staged[EVICT_BASE]);
      assert (!(waiting[EVICT_BASE] || pending[EVICT_BASE] || parked[EVICT_BASE]));
      for (int unsigned s = 0; s < 4; s++) begin
        if (stages[s].valid && !stages[s].orphan) begin
          assert (busy_q[stages[s].flat]);
          assert (line_q[stages[s].flat] == stages[s].line);
        end
      end
      if (h_q.valid && h_q.is_new) begin
        assert (!busy_q[h_q.flat]);
        assert (32'(h_q.flat) < NEW_TRACKERS);
      end
      if (h_q.valid && !h_q.is_new && busy_q[h_q.flat]) begin
        assert (line_q[h_q.flat] == h_q.line);
      end

      // The line match of the compare and decide items stays exact, because the hazard stage
      // writes only in the cycles the items move.
      for (int unsigned e = 0; e < N; e++) begin
        if (m_q.valid) begin
          assert (u_dut.line_match_q[e] == (busy_q[e] && line_q[e] == m_q.line));
        end
        if (d_q.valid) begin
          assert (u_dut.same_line_q[e] == (busy_q[e] && line_q[e] == d_q.line));
        end
      end
    end
  end

  // CHAINS
  logic new_on_busy_line;
  logic [FLAT_W:0] tails_on_line [N];

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      tails_on_line[e] = '0;
      for (int unsigned f = 0; f < N; f++) begin
        tails_on_line[e] += (FLAT_W + 1)'(member[f] & tail[f] & (line_q[f] == line_q[e]));
      end
    end
  end

  always_comb begin
    new_on_busy_line = 1'b0;
    for (int unsigned e = 0; e < N; e++) begin
      new_on_busy_line |= member[e] & ~free[e] & (line_q[e] == h_cur.line)
                        & (flat_t'(e) != h_cur.flat);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned e = 0; e < N; e++) begin
        if (busy_q[e] && waiting[e]) begin
          assert (pred[e] != flat_t'(e));
          assert (member[pred[e]]);
          assert (line_q[pred[e]] == line_q[e]);
        end
        if (busy_q[e]) begin
          assert (leads[e] || (!member[e]));
        end
        if (member[e]) begin
          assert (tail[e] == !successor[e]);
          assert (tails_on_line[e] == 1);
        end else begin
          assert (!tail[e]);
          assert (!successor[e]);
        end
        for (int unsigned f = e + 1; f < N; f++) begin
          if (holder[e] && holder[f]) begin
            assert (line_q[e] != line_q[f]);
          end
          if (busy_q[e] && waiting[e] && busy_q[f] && waiting[f]) begin
            assert (pred[e] != pred[f]);
          end
        end
      end
    end
  end

  // A new request on a line with a transaction joins the tail of its chain.
  always_comb begin
    if (rst_n) begin
      if (h_live && h_cur.is_new && new_on_busy_line) begin
        assert (h_wait);
      end
    end
  end

  // REACHABILITY
  logic [N-1:0] waiter_behind_waiter;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      waiter_behind_waiter[e] = busy_q[e] & waiting[e] & waiting[pred[e]];
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (waiter_behind_waiter != '0);
      cover (d_fire && d_give_up && u_dut.decide_has_successor);
      cover (u_dut.unlink_valid && u_dut.unlink_pred_freeing);
      cover (u_dut.unlink_valid && h_wait && u_dut.tail_unlinked);
      cover (u_dut.give_up_join && u_dut.line_tail_unlinked);
      cover (u_dut.join_behind_decide);
    end
  end

endmodule
