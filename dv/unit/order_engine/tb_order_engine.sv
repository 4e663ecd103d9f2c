// Ordering engine testbench with behavioural neighbours and a reference model.
module tb_order_engine
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_oe_tb_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  // Not used by the engine; present so that every shared configuration builds.
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_SLICES      = 8
);

  localparam int NW = NUM_WR_TRACKERS;
  localparam int NR = NUM_RD_TRACKERS;
  localparam int NS = NUM_STREAMS;

  // DUT
  logic                    clk;
  logic                    rst_n;
  mkc_burst_alloc_t        fe_all_wburst_alloc;
  mkc_wr_alloc_t           fe_all_wr_alloc;
  mkc_burst_alloc_t        fe_all_rburst_alloc;
  mkc_rd_alloc_t           fe_all_rd_alloc;
  mkc_burst_release_t      oe_fe_rburst_release;
  logic [NW-1:0]           wt_oe_cmp_ok_vec;
  logic [NW-1:0]           wt_oe_abort_ack_vec;
  mkc_idx_event_t          wt_oe_drop_retire;
  mkc_idx_event_t          rt_oe_release;
  logic                    fp_oe_ack_credit_ok;
  mkc_ack_t                oe_all_ack_q;
  logic [NW-1:0]           oe_wt_blocked;
  logic [NR-1:0]           oe_rt_blocked;
  logic [NS-1:0]           cu_oe_hold;
  mkc_abort_t              cu_all_abort;
  logic [NW-1:0]           oe_wt_abort_vec;
  logic [NS-1:0]           oe_cu_stream_busy;
  mkc_line_addr_t          oe_all_wr_line_addr [NW];
  mkc_line_addr_t          oe_all_rd_line_addr [NR];
  mkc_stream_t             oe_all_wr_stream [NW];
  mkc_stream_t             oe_all_rd_stream [NR];

  mkc_order_engine #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NS)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fe_all_wburst_alloc  (fe_all_wburst_alloc),
    .fe_all_wr_alloc      (fe_all_wr_alloc),
    .fe_all_rburst_alloc  (fe_all_rburst_alloc),
    .fe_all_rd_alloc      (fe_all_rd_alloc),
    .oe_fe_rburst_release (oe_fe_rburst_release),
    .wt_oe_cmp_ok_vec     (wt_oe_cmp_ok_vec),
    .wt_oe_abort_ack_vec  (wt_oe_abort_ack_vec),
    .wt_oe_drop_retire    (wt_oe_drop_retire),
    .rt_oe_release        (rt_oe_release),
    .fp_oe_ack_credit_ok  (fp_oe_ack_credit_ok),
    .oe_all_ack_q         (oe_all_ack_q),
    .oe_wt_blocked        (oe_wt_blocked),
    .oe_rt_blocked        (oe_rt_blocked),
    .cu_oe_hold           (cu_oe_hold),
    .cu_all_abort         (cu_all_abort),
    .oe_wt_abort_vec      (oe_wt_abort_vec),
    .oe_cu_stream_busy    (oe_cu_stream_busy),
    .oe_all_wr_line_addr  (oe_all_wr_line_addr),
    .oe_all_rd_line_addr  (oe_all_rd_line_addr),
    .oe_all_wr_stream     (oe_all_wr_stream),
    .oe_all_rd_stream     (oe_all_rd_stream)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // KNOBS
  int  gen_enable;
  int  p_aw;               // percent per cycle
  int  p_ar;
  int  p_split;
  int  p_rsplit;
  int  p_send;
  int  p_relaxed;
  int  p_accept_err;
  int  p_cmp_err;          // per mille of completions
  int  p_fail_wait;        // per 100000 cycles of a sent write
  int  p_credit;
  int  credit_force;       // -1 random, 0 or 1 forced
  int  max_lines;
  int  active_streams;
  int  line_pool;          // 0 gives a fresh line every op
  longint line_base;
  int  lat_min;
  int  lat_max;
  int  rd_lat_min;
  int  rd_lat_max;
  int  data_max;
  int  bcast_min;
  int  bcast_max;
  int  reenable_auto;
  int  reenable_min;
  int  reenable_max;
  int  lowest_tag;
  int  id_pool;            // 0 gives every read burst its own AXI ID

  // NEIGHBOUR STATE
  oe_ref_model model;
  oe_write     w_obj [NW];
  int          w_data_cycle [NW];
  int          w_cmp_cycle [NW];
  bit          w_cmp_ok [NW];
  oe_read      r_obj [NR];
  int          r_data_cycle [NR];
  int          r_free_cycle [NR];
  bit          r_busy [NR];        // tag held by the read tracker
  oe_wburst    wsplit_q[$];
  oe_rburst    rstore[$];          // accepted and not fully split
  oe_rburst    rsplit_q[$];        // released by the engine, in release order
  oe_rburst    id_order[int][$];   // unfinished read bursts per AXI ID, in acceptance order
  oe_rburst    rburst_last;        // accepted last cycle, path not yet known
  oe_wburst    dir_aw_q[$];
  oe_rburst    dir_ar_q[$];
  bit          rb_index_used [NR];
  oe_failure   fail_q[$];
  bit          contained [MAX_STREAMS];
  int          contain_from [MAX_STREAMS];
  int          reenable_at [MAX_STREAMS];
  int          cycle;
  int          burst_uid;
  int          error_count;
  int          last_progress;

  // Inputs driven this cycle, kept for the checks of the next cycle.
  logic [NW-1:0] drv_cmp_ok;
  logic [NW-1:0] drv_abort_ack;
  logic [NS-1:0] drv_hold;
  logic          drv_credit;
  logic [NW-1:0] last_cmp_ok;
  logic [NW-1:0] last_abort_ack;
  logic [NS-1:0] last_hold;
  logic          last_credit;
  oe_failure     fail_now[$];
  oe_failure     bcast_now;
  oe_wburst      wburst_now;
  oe_write       walloc_now;
  oe_wburst      walloc_burst_now;
  oe_rburst      rburst_now;
  oe_read        ralloc_now;
  int            starve [NW];
  int            last_alloc_stream;

  // Per-cycle results for directed code.
  bit          commit_now;
  int          commits_total;
  int          aborts_total;
  int          drops_total;
  int          reads_total;
  int          releases_total;
  int          release_errs_total;
  int          failures_total;

  // Coverage of the corner cases
  int cov_alloc_retire;
  int cov_alloc_drop;
  int cov_alloc_pick;
  int cov_snapshot_complete;
  int cov_lookup_tail_leaves;
  int cov_fence_err_release;
  int cov_same_cycle_line;
  int cov_fence_full;
  int cov_abort_marks;

  function automatic int urand(int range);
    return (range <= 0) ? 0 : int'($urandom_range(range - 1, 0));
  endfunction

  function automatic int urange(int low, int high);
    return (high <= low) ? low : low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic void fail(string text);
    error_count++;
    if (error_count <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void drain_model_errors();
    while (model.errors.size() > 0) fail(model.errors.pop_front());
  endfunction

  // CONFIGURATION
  function automatic void knobs_quiet();
    gen_enable     = 0;
    p_aw           = 0;
    p_ar           = 0;
    p_split        = 100;
    p_rsplit       = 100;
    p_send         = 100;
    p_relaxed      = 0;
    p_accept_err   = 0;
    p_cmp_err      = 0;
    p_fail_wait    = 0;
    p_credit       = 100;
    credit_force   = 1;
    max_lines      = 4;
    active_streams = NS;
    line_pool      = 0;
    lat_min        = 2;
    lat_max        = 6;
    rd_lat_min     = 2;
    rd_lat_max     = 6;
    data_max       = 2;
    bcast_min      = 1;
    bcast_max      = 4;
    reenable_auto  = 0;
    reenable_min   = 20;
    reenable_max   = 100;
    lowest_tag     = 1;
    id_pool        = 0;
  endfunction

  function automatic int pick_stream();
    int stream;
    stream = urand((active_streams < NS) ? active_streams : NS);
    // a rare out-of-range stream, answered as an error burst
    if (NS < MAX_STREAMS && urand(200) == 0) stream = NS;
    return stream;
  endfunction

  function automatic longint pick_line();
    if (line_pool == 0) begin
      line_base++;
      return line_base;
    end
    return line_base + longint'(urand(line_pool));
  endfunction

  function automatic bit stream_closed(int stream);
    return (stream >= NS) || (contained[stream] && contain_from[stream] <= cycle);
  endfunction

  // DIRECTED REQUESTS
  function automatic oe_wburst dir_aw(int stream, bit relaxed, longint lines[$]);
    oe_wburst b;
    b         = new();
    b.uid     = burst_uid++;
    b.stream  = stream;
    b.relaxed = relaxed;
    b.lines   = lines;
    dir_aw_q.push_back(b);
    return b;
  endfunction

  function automatic int read_id(int uid);
    return (id_pool == 0) ? (uid % (1 << ID_W)) : urand(id_pool);
  endfunction

  function automatic oe_rburst dir_ar(int stream, bit relaxed, longint lines[$], int id = -1);
    oe_rburst b;
    b         = new();
    b.uid     = burst_uid++;
    b.id      = (id >= 0) ? id : read_id(b.uid);
    b.stream  = stream;
    b.relaxed = relaxed;
    b.lines   = lines;
    dir_ar_q.push_back(b);
    return b;
  endfunction

  function automatic int free_write_tag();
    int found;
    int start;
    found = -1;
    start = lowest_tag ? 0 : urand(NW);
    for (int k = 0; k < NW; k++) begin
      int t;
      t = (start + k) % NW;
      if (w_obj[t] == null) begin
        found = t;
        break;
      end
    end
    return found;
  endfunction

  function automatic int free_read_tag();
    int found;
    int start;
    found = -1;
    start = lowest_tag ? 0 : urand(NR);
    for (int k = 0; k < NR; k++) begin
      int t;
      t = (start + k) % NR;
      if (!r_busy[t]) begin
        found = t;
        break;
      end
    end
    return found;
  endfunction

  function automatic int free_rburst_index();
    for (int k = 0; k < NR; k++) begin
      if (!rb_index_used[k]) return k;
    end
    return -1;
  endfunction

  int fail_cycles[int][$];  // failure cycles per stream, for directed checks

  function automatic bit failed_between(int stream, int first, int last);
    if (!fail_cycles.exists(stream)) return 0;
    foreach (fail_cycles[stream][k]) begin
      if (fail_cycles[stream][k] >= first && fail_cycles[stream][k] <= last) return 1;
    end
    return 0;
  endfunction

  function automatic void new_failure(int tag);
    oe_failure f;
    f            = new();
    f.stream     = w_obj[tag].stream;
    f.write      = w_obj[tag];
    f.fail_cycle = cycle;
    fail_cycles[f.stream].push_back(cycle);
    w_obj[tag].failed = 1;
    fail_q.push_back(f);
    fail_now.push_back(f);
  endfunction

  // READ RETURN ORDER
  // The read tracker sends R beats per AXI ID in acceptance order and the lines of a burst in
  // order, and frees a tag once its beats are out.
  function automatic bit r_turn(oe_read r);
    oe_rburst b;
    b = r.burst;
    if (!id_order.exists(b.id) || id_order[b.id][0] != b) return 0;
    foreach (b.ops[k]) begin
      if (b.ops[k] == r) return 1;
      if (!b.ops[k].freed) return 0;
    end
    return 0;
  endfunction

  function automatic bit r_finished(oe_rburst b);
    if (b.split_count < b.lines.size()) return 0;
    foreach (b.ops[k]) if (!b.ops[k].freed) return 0;
    return 1;
  endfunction

  function automatic void retire_finished_reads();
    int ids[$];
    foreach (id_order[id]) ids.push_back(id);
    foreach (ids[k]) begin
      while (id_order[ids[k]].size() > 0 && r_finished(
          id_order[ids[k]][0]
      )) begin
        void'(id_order[ids[k]].pop_front());
      end
      if (id_order[ids[k]].size() == 0) id_order.delete(ids[k]);
    end
  endfunction

  // DRIVE
  // Computes every input of the engine for this cycle from the neighbour state.
  task automatic drive();
    mkc_burst_alloc_t wba;
    mkc_wr_alloc_t    wa;
    mkc_burst_alloc_t rba;
    mkc_rd_alloc_t    ra;
    mkc_abort_t       abort;
    mkc_idx_event_t   drop;
    mkc_idx_event_t   rrel;
    logic [NW-1:0]    ok_vec;
    logic [NW-1:0]    ack_vec;
    logic [NS-1:0]    hold;
    int               start;

    wba              = '0;
    wa               = '0;
    rba              = '0;
    ra               = '0;
    abort            = '0;
    drop             = '0;
    rrel             = '0;
    bcast_now        = null;
    wburst_now       = null;
    walloc_now       = null;
    walloc_burst_now = null;
    rburst_now       = null;
    ralloc_now       = null;
    fail_now.delete();

    // completion flags, registered state of the write tracker
    for (int t = 0; t < NW; t++) begin
      oe_write w;
      w          = w_obj[t];
      ok_vec[t]  = (w != null) && w.done && w_cmp_ok[t] && !w.failed && !w.aborted;
      ack_vec[t] = (w != null) && w.done && (w.failed || w.aborted || !w_cmp_ok[t]);
    end

    // containment: one broadcast per cycle, registered after the failure
    if (fail_q.size() > 0 && fail_q[0].fail_cycle + bcast_min <= cycle
        && (cycle - fail_q[0].fail_cycle >= bcast_max || urand(
            3
        ) == 0)) begin
      oe_failure f;
      int        s;
      f                 = fail_q.pop_front();
      s                 = f.stream;
      f.broadcast_cycle = cycle;
      bcast_now         = f;
      abort.valid       = 1'b1;
      abort.stream      = mkc_stream_t'(s);
      abort.tag         = mkc_idx_t'(f.write.tag);
      if (!contained[s]) begin
        contained[s]    = 1;
        contain_from[s] = cycle;
      end
      reenable_at[s] = cycle + urange(reenable_min, reenable_max);
      foreach (wsplit_q[k]) if (wsplit_q[k].stream == s) wsplit_q[k].marked = 1;
      foreach (rstore[k]) if (rstore[k].stream == s) rstore[k].marked = 1;
    end

    for (int s = 0; s < MAX_STREAMS; s++) begin
      bit pending;
      pending = 0;
      foreach (fail_q[k]) if (fail_q[k].stream == s) pending = 1;
      if (reenable_auto && contained[s] && !pending && cycle >= reenable_at[s]
          && !(bcast_now != null && bcast_now.stream == s)) begin
        contained[s] = 0;
      end
    end

    // write completions and failures while waiting
    for (int t = 0; t < NW; t++) begin
      oe_write w;
      w = w_obj[t];
      if (w == null || !w.sent || w.done) continue;
      if (!w.hold_completion && cycle >= w_cmp_cycle[t]) begin
        bit ok;
        ok = (w.force_status >= 0) ? bit'(w.force_status) : (urand(1000) >= p_cmp_err);
        w.done     = 1;
        w_cmp_ok[t] = ok;
        if (!ok && !w.failed) new_failure(t);
      end else if (!w.failed && !w.aborted && (w.fail_request || (p_fail_wait > 0 && urand(
              100000
          ) < p_fail_wait))) begin
        new_failure(t);
      end
    end

    // hold: registered, so a failure holds its stream from the next cycle through its
    // broadcast cycle
    hold = '0;
    foreach (fail_q[k]) begin
      if (fail_q[k].stream < NS && fail_q[k].fail_cycle < cycle) hold[fail_q[k].stream] = 1'b1;
    end
    if (bcast_now != null) hold[bcast_now.stream] = 1'b1;

    // drop of an aborted write that never went out
    start = urand(NW);
    for (int k = 0; k < NW; k++) begin
      int      t;
      oe_write w;
      t = (start + k) % NW;
      w = w_obj[t];
      if (w != null && w.aborted && !w.sent && !w.hold_drop && cycle >= w_data_cycle[t]
          && !oe_wt_blocked[t]) begin
        drop.valid = 1'b1;
        drop.tag   = mkc_idx_t'(t);
        break;
      end
    end

    // read data complete, one release per cycle
    start = urand(NR);
    for (int k = 0; k < NR; k++) begin
      int t;
      t = (start + k) % NR;
      if (r_obj[t] != null && r_obj[t].sent && !r_obj[t].released && !r_obj[t].hold_data
          && cycle >= r_data_cycle[t]) begin
        rrel.valid = 1'b1;
        rrel.tag   = mkc_idx_t'(t);
        break;
      end
    end

    // write burst acceptance
    if (wsplit_q.size() < NW) begin
      oe_wburst b;
      b = null;
      if (dir_aw_q.size() > 0) begin
        b = dir_aw_q.pop_front();
      end else if (gen_enable && urand(100) < p_aw) begin
        int lines;
        b         = new();
        b.uid     = burst_uid++;
        b.stream  = pick_stream();
        b.relaxed = urand(100) < p_relaxed;
        b.err     = urand(100) < p_accept_err;
        lines     = urange(1, max_lines);
        for (int k = 0; k < lines; k++) b.lines.push_back(pick_line());
      end
      if (b != null) begin
        b.err |= stream_closed(b.stream);
        b.accept_cycle  = cycle;
        wba.valid       = 1'b1;
        wba.burst       = mkc_idx_t'(b.uid % NW);
        wba.id          = mkc_axi_id_t'(b.uid);
        wba.stream      = mkc_stream_t'(b.stream);
        wba.relaxed     = b.relaxed;
        wba.err         = b.err;
        wsplit_q.push_back(b);
        wburst_now = b;
      end
    end

    // write splitter, one line op per cycle
    if (wsplit_q.size() > 0 && urand(100) < p_split) begin
      oe_wburst b;
      bit       with_tag;
      int       t;
      b      = wsplit_q[0];
      with_tag = !b.err && !b.marked;
      t      = with_tag ? free_write_tag() : 0;
      if (!with_tag || t >= 0) begin
        wa.valid     = 1'b1;
        wa.has_tag   = with_tag;
        wa.tag       = mkc_idx_t'(t);
        wa.line_addr = mkc_line_addr_t'(b.lines[b.split_count]);
        wa.stream    = mkc_stream_t'(b.stream);
        wa.relaxed   = b.relaxed;
        wa.burst     = mkc_idx_t'(b.uid % NW);
        wa.last      = (b.split_count == b.lines.size() - 1);
        if (with_tag) begin
          oe_write w;
          w                 = new();
          w.tag             = t;
          w.stream          = b.stream;
          w.relaxed         = b.relaxed;
          w.line            = b.lines[b.split_count];
          w.burst           = b;
          w.hold_completion = b.hold_completion;
          w.hold_drop       = b.hold_drop;
          walloc_now        = w;
        end
        walloc_burst_now = b;
      end
    end

    // read burst acceptance
    if (free_rburst_index() >= 0) begin
      oe_rburst b;
      b = null;
      if (dir_ar_q.size() > 0) begin
        b = dir_ar_q.pop_front();
      end else if (gen_enable && urand(100) < p_ar) begin
        int lines;
        b         = new();
        b.uid     = burst_uid++;
        b.id      = read_id(b.uid);
        b.stream  = pick_stream();
        b.relaxed = urand(100) < p_relaxed;
        b.err     = urand(100) < p_accept_err;
        lines     = urange(1, max_lines);
        for (int k = 0; k < lines; k++) b.lines.push_back(pick_line());
      end
      if (b != null) begin
        // a read accepted in the broadcast cycle may still see the stream open
        b.err |= stream_closed(
            b.stream
        ) && !(bcast_now != null && bcast_now.stream == b.stream && urand(
            2
        ) == 0);
        b.index         = free_rburst_index();
        b.accept_cycle  = cycle;
        rba.valid       = 1'b1;
        rba.burst       = mkc_idx_t'(b.index);
        rba.id          = mkc_axi_id_t'(b.id);
        rba.stream      = mkc_stream_t'(b.stream);
        rba.relaxed     = b.relaxed;
        rba.err         = b.err;
        rb_index_used[b.index] = 1;
        rstore.push_back(b);
        rburst_now = b;
      end
    end

    // read splitter, one line op per cycle, of bursts the engine released
    if (rsplit_q.size() > 0 && urand(100) < p_rsplit) begin
      oe_rburst b;
      bit       with_tag;
      int       t;
      b      = rsplit_q[0];
      with_tag = !b.err && !b.release_err && !b.marked;
      t      = with_tag ? free_read_tag() : 0;
      if (!with_tag || t >= 0) begin
        ra.valid     = 1'b1;
        ra.has_tag   = with_tag;
        ra.tag       = mkc_idx_t'(t);
        ra.line_addr = mkc_line_addr_t'(b.lines[b.split_count]);
        ra.stream    = mkc_stream_t'(b.stream);
        ra.burst     = mkc_idx_t'(b.index);
        ra.last      = (b.split_count == b.lines.size() - 1);
        if (with_tag) begin
          oe_read r;
          r           = new();
          r.tag       = t;
          r.line      = b.lines[b.split_count];
          r.burst     = b;
          r.hold_data = b.hold_data;
          b.ops.push_back(r);
          ralloc_now = r;
        end
        b.split_count++;
        if (b.split_count == b.lines.size()) begin
          int found[$];
          void'(rsplit_q.pop_front());
          found = rstore.find_first_index(x) with (x == b);
          if (found.size() > 0) rstore.delete(found[0]);
          rb_index_used[b.index] = 0;
        end
      end
    end

    drv_cmp_ok    = ok_vec;
    drv_abort_ack = ack_vec;
    drv_hold      = hold;
    drv_credit    = (credit_force >= 0) ? logic'(credit_force) : logic'(urand(100) < p_credit);

    fe_all_wburst_alloc = wba;
    fe_all_wr_alloc     = wa;
    fe_all_rburst_alloc = rba;
    fe_all_rd_alloc     = ra;
    wt_oe_cmp_ok_vec    = ok_vec;
    wt_oe_abort_ack_vec = ack_vec;
    wt_oe_drop_retire   = drop;
    rt_oe_release       = rrel;
    fp_oe_ack_credit_ok = drv_credit;
    cu_oe_hold          = hold;
    cu_all_abort        = abort;
  endtask

  // OBSERVE
  // Checks the outputs of this cycle against the model, then applies the cycle's events.
  task automatic observe();
    tag_vec_t      wr_blocked;
    tag_vec_t      rd_blocked;
    tag_vec_t      expect_abort;
    tag_vec_t      got_abort;
    mkc_ack_t      ack;
    mkc_burst_release_t rel;
    int            ack_tag;
    oe_write       acked;
    int            rel_stream;

    wr_blocked = '0;
    rd_blocked = '0;
    got_abort  = '0;
    for (int t = 0; t < NW; t++) wr_blocked[t] = oe_wt_blocked[t];
    for (int t = 0; t < NR; t++) rd_blocked[t] = oe_rt_blocked[t];
    for (int t = 0; t < NW; t++) got_abort[t] = oe_wt_abort_vec[t];
    ack        = oe_all_ack_q;
    rel        = oe_fe_rburst_release;
    ack_tag    = ack.valid ? int'(ack.tag) : -1;
    commit_now = 0;
    rel_stream = -1;

    // same-line order
    model.check_blocked(wr_blocked, rd_blocked, cycle);

    // abort vector
    expect_abort = '0;
    if (cu_all_abort.valid) expect_abort = model.expected_abort(int'(cu_all_abort.tag), ack_tag);
    if (got_abort != expect_abort) begin
      fail($sformatf("abort vector %h, expected %h", got_abort, expect_abort));
    end
    if (cu_all_abort.valid && got_abort != '0) cov_abort_marks++;

    // acknowledge of the pick made last cycle
    acked = null;
    if (ack.valid) begin
      acked = model.wr_by_tag[ack_tag];
      if (acked == null) begin
        fail($sformatf("acknowledge of free write tag %0d", ack_tag));
      end else begin
        if (!last_credit) fail($sformatf("write %0d picked without a response credit", ack_tag));
        if (last_hold[acked.stream])
          fail($sformatf("write %0d picked while stream %0d held", ack_tag, acked.stream));
        if (ack.commit) begin
          if (!last_cmp_ok[ack_tag])
            fail($sformatf("write %0d committed without an OK completion", ack_tag));
          if (!acked.relaxed && !model.next_in_stream(acked, -1, cycle - 1)) begin
            fail($sformatf(
                 "strict write %0d (uid %0d) committed ahead of an older write", ack_tag, acked.uid
                 ));
          end
          model.check_commit_failures(acked, cycle - 1);
          acked.ack_cycle = cycle;
          commit_now = 1;
          commits_total++;
        end else begin
          acked.ack_cycle = cycle;
          if (!last_abort_ack[ack_tag]) begin
            fail($sformatf("write %0d acknowledged as abort without a request", ack_tag));
          end
          aborts_total++;
        end
        if (last_alloc_stream == acked.stream) cov_alloc_pick++;
      end
    end

    // read burst release
    if (rel.valid) begin
      oe_rburst b;
      b = model.pending_reads.exists(int'(rel.burst)) ? model.pending_reads[int'(rel.burst)] : null;
      model.check_release(int'(rel.burst), rel.err, cycle - 1);
      releases_total++;
      if (rel.err) release_errs_total++;
      if (b != null) begin
        rel_stream = b.stream;
        if (!b.relaxed && !b.err && !rel.err && last_hold[b.stream]) begin
          fail($sformatf("strict read burst %0d released while stream %0d held", b.index, b.stream
               ));
        end
        if (rel.err && !b.relaxed && !b.err) begin
          foreach (b.earlier[k])
          foreach (b.earlier[k].ops[m]) begin
            if (b.earlier[k].ops[m].failed) cov_fence_err_release++;
          end
        end
        rsplit_q.push_back(b);
      end
    end

    // the path of last cycle's read burst depends on the releases of that cycle
    if (rburst_last != null) model.settle_rburst(rburst_last);
    rburst_last = null;

    // stream busy, with one cycle of slack at either end
    for (int s = 0; s < NS; s++) begin
      bit low;
      bit high;
      low  = model.strict_waiting(s);
      high = low || (rel_stream == s)
          || (rburst_now != null && rburst_now.stream == s && !rburst_now.relaxed && !rburst_now.err);
      if (low && !oe_cu_stream_busy[s])
        fail($sformatf("stream %0d not busy with a strict read waiting", s));
      if (oe_cu_stream_busy[s] && !high) fail($sformatf("stream %0d busy with nothing waiting", s));
    end

    // every legal candidate is picked within two rounds of the arbiters
    for (int t = 0; t < NW; t++) begin
      oe_write w;
      bit      eligible;
      w = model.wr_by_tag[t];
      if (w == null || t == ack_tag) begin
        starve[t] = 0;
        continue;
      end
      eligible = drv_abort_ack[t] ||
          (drv_cmp_ok[t] && (w.relaxed || model.next_in_stream(w, ack_tag, cycle)));
      if (!eligible) begin
        starve[t] = 0;
      end else if (drv_credit && !drv_hold[w.stream]) begin
        starve[t]++;
        if (starve[t] == 2 * NW + 4) fail($sformatf("write %0d eligible but not picked", t));
      end
    end

    // coverage of the corner cases
    if (walloc_now != null) begin
      if (acked != null && acked.stream == walloc_now.stream) cov_alloc_retire++;
      if (wt_oe_drop_retire.valid && w_obj[wt_oe_drop_retire.tag].stream == walloc_now.stream) begin
        cov_alloc_drop++;
      end
    end
    begin
      longint leaving[$];
      if (acked != null && model.is_tail(ack_tag, acked.line)) leaving.push_back(acked.line);
      if (wt_oe_drop_retire.valid) begin
        oe_write w;
        w = w_obj[wt_oe_drop_retire.tag];
        if (model.is_tail(int'(wt_oe_drop_retire.tag), w.line)) leaving.push_back(w.line);
      end
      if (rt_oe_release.valid) begin
        oe_read r;
        r = r_obj[rt_oe_release.tag];
        if (model.is_tail(NW + int'(rt_oe_release.tag), r.line)) leaving.push_back(r.line);
      end
      foreach (leaving[k]) begin
        if ((walloc_now != null && walloc_now.line == leaving[k])
            || (ralloc_now != null && ralloc_now.line == leaving[k])) begin
          cov_lookup_tail_leaves++;
        end
      end
    end
    if (walloc_now != null && ralloc_now != null && walloc_now.line == ralloc_now.line) begin
      cov_same_cycle_line++;
    end
    if (&u_dut.u_fence.u_fence_queue.valid_q) cov_fence_full++;
    if (u_dut.u_fence.u_fence_queue.insert) begin
      for (int t = 0; t < NW; t++) begin
        if (drv_cmp_ok[t] && !last_cmp_ok[t]
            && w_obj[t].stream == int'(u_dut.u_fence.u_fence_queue.insert_stream)) begin
          cov_snapshot_complete++;
        end
      end
    end

    // MODEL AND NEIGHBOUR UPDATE
    for (int t = 0; t < NW; t++) begin
      if (drv_cmp_ok[t] && model.wr_by_tag[t] != null) model.wr_by_tag[t].ok_seen = 1;
    end

    if (acked != null) begin
      model.retire_write(ack_tag, ack.commit);
      w_obj[ack_tag] = null;
      last_progress  = cycle;
    end
    if (wt_oe_drop_retire.valid) begin
      int t;
      t = int'(wt_oe_drop_retire.tag);
      w_obj[t].dropped = 1;
      drops_total++;
      model.retire_write(t, 1'b0);
      w_obj[t]      = null;
      last_progress = cycle;
    end
    if (rt_oe_release.valid) begin
      int t;
      t = int'(rt_oe_release.tag);
      model.release_read(t);
      reads_total++;
      r_free_cycle[t] = cycle + urange(1, 8);
      last_progress   = cycle;
    end

    if (wburst_now != null) model.accept_wburst(wburst_now);
    last_alloc_stream = -1;
    if (walloc_burst_now != null) begin
      oe_wburst b;
      b = walloc_burst_now;
      if (walloc_now != null) begin
        oe_write w;
        w = walloc_now;
        model.alloc_write(w, cycle);
        b.ops.push_back(w);
        w_obj[w.tag]        = w;
        w_data_cycle[w.tag] = cycle + urange(1, data_max);
        w_cmp_ok[w.tag]     = 0;
        last_alloc_stream   = w.stream;
      end
      b.split_count++;
      if (b.split_count == b.lines.size()) void'(wsplit_q.pop_front());
      last_progress = cycle;
    end
    if (ralloc_now != null) begin
      model.alloc_read(ralloc_now);
      r_obj[ralloc_now.tag]  = ralloc_now;
      r_busy[ralloc_now.tag] = 1;
      last_progress          = cycle;
    end
    if (rburst_now != null) begin
      model.accept_rburst(rburst_now);
      id_order[rburst_now.id].push_back(rburst_now);
      rburst_last = rburst_now;
    end
    if (rel.valid) last_progress = cycle;

    // failures and broadcasts
    foreach (fail_now[k]) model.add_failure(fail_now[k]);
    failures_total += fail_now.size();
    if (bcast_now != null) begin
      model.add_broadcast(bcast_now.stream, cycle);
      for (int t = 0; t < NW; t++) begin
        if (oe_wt_abort_vec[t] && w_obj[t] != null) begin
          w_obj[t].aborted = 1;
          if (w_obj[t].dead_cycle < 0) w_obj[t].dead_cycle = cycle;
        end
      end
      if (w_obj[bcast_now.write.tag] == bcast_now.write && bcast_now.write.dead_cycle < 0) begin
        bcast_now.write.dead_cycle = cycle;
      end
    end

    // requests of the trackers
    for (int t = 0; t < NW; t++) begin
      oe_write w;
      w = w_obj[t];
      if (w != null && !w.sent && !w.aborted && cycle >= w_data_cycle[t] && !oe_wt_blocked[t]
          && urand(
              100
          ) < p_send) begin
        w.sent         = 1;
        w_cmp_cycle[t] = cycle + urange(lat_min, lat_max);
      end
    end
    for (int t = 0; t < NR; t++) begin
      oe_read r;
      r = r_obj[t];
      // the blocked flag of a read allocated this cycle is not out yet
      if (r != null && r != ralloc_now && !r.sent && !oe_rt_blocked[t] && urand(100) < p_send) begin
        r.sent          = 1;
        r_data_cycle[t] = cycle + urange(rd_lat_min, rd_lat_max);
      end
      if (r != null && r.released && cycle >= r_free_cycle[t] && r_turn(r)) begin
        r.freed   = 1;
        r_obj[t]  = null;
        r_busy[t] = 0;
      end
    end
    retire_finished_reads();

    last_cmp_ok    = drv_cmp_ok;
    last_abort_ack = drv_abort_ack;
    last_hold      = drv_hold;
    last_credit    = drv_credit;
    drain_model_errors();
  endtask

  // RESET
  int reset_cycles;  // cycles left in a reset asserted by the test

  function automatic void quiet_inputs();
    fe_all_wburst_alloc = '0;
    fe_all_wr_alloc     = '0;
    fe_all_rburst_alloc = '0;
    fe_all_rd_alloc     = '0;
    wt_oe_cmp_ok_vec    = '0;
    wt_oe_abort_ack_vec = '0;
    wt_oe_drop_retire   = '0;
    rt_oe_release       = '0;
    fp_oe_ack_credit_ok = 1'b0;
    cu_oe_hold          = '0;
    cu_all_abort        = '0;
  endfunction

  // The neighbours are reset with the engine, so every tracker and burst is forgotten.
  function automatic void clear_state();
    model = new(NW, NR);
    for (int t = 0; t < NW; t++) begin
      w_obj[t]  = null;
      starve[t] = 0;
    end
    for (int t = 0; t < NR; t++) begin
      r_obj[t]         = null;
      r_busy[t]        = 0;
      rb_index_used[t] = 0;
    end
    for (int s = 0; s < MAX_STREAMS; s++) contained[s] = 0;
    wsplit_q.delete();
    rstore.delete();
    rsplit_q.delete();
    id_order.delete();
    rburst_last = null;
    fail_q.delete();
    last_cmp_ok       = '0;
    last_abort_ack    = '0;
    last_hold         = '0;
    last_credit       = 1'b0;
    last_alloc_stream = -1;
  endfunction

  function automatic void check_quiet();
    if (oe_all_ack_q.valid || oe_fe_rburst_release.valid || oe_cu_stream_busy != '0
        || oe_wt_blocked != '0 || oe_rt_blocked != '0 || oe_wt_abort_vec != '0) begin
      fail("engine output active during reset");
    end
  endfunction

  // CYCLE
  // Inputs are driven just after the clock edge and the outputs checked once they settle.
  event cycle_done;

  initial begin
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      if (reset_cycles > 0) begin
        rst_n = 1'b0;
        clear_state();
        quiet_inputs();
        #1;
        check_quiet();
        reset_cycles--;
        // released between edges, so the next cycle is the first one out of reset
        if (reset_cycles == 0) rst_n = 1'b1;
      end else begin
        drive();
        #1;
        observe();
        if (cycle - last_progress > 5000 && !idle()) begin
          fail("no progress for 5000 cycles");
          last_progress = cycle;
        end
      end
      ->cycle_done;
    end
  end

  task automatic step(int count = 1);
    repeat (count) @(cycle_done);
  endtask

  function automatic bit idle();
    return model.live_writes() == 0 && model.live_reads() == 0 && wsplit_q.size() == 0
        && rstore.size() == 0 && rsplit_q.size() == 0 && dir_aw_q.size() == 0
        && dir_ar_q.size() == 0 && model.pending_reads.num() == 0 && fail_q.size() == 0
        && id_order.num() == 0;
  endfunction

  // Lets every outstanding operation finish; a hang is an error.
  task automatic wait_idle(string what, int limit = 20000);
    int start;
    start = cycle;
    while (!idle() && cycle - start < limit) step();
    if (!idle()) begin
      fail($sformatf(
           "%s: not idle after %0d cycles (writes %0d, reads %0d, read bursts %0d, failures %0d)",
           what,
           limit,
           model.live_writes(),
           model.live_reads(),
           model.pending_reads.num(),
           fail_q.size()
           ));
    end
    for (int s = 0; s < MAX_STREAMS; s++) contained[s] = 0;
  endtask

  task automatic wait_until_sent(oe_write w, int limit = 2000);
    int start;
    start = cycle;
    while (!w.sent && cycle - start < limit) step();
    if (!w.sent) fail($sformatf("write uid %0d never sent", w.uid));
  endtask

  task automatic wait_until_ok(oe_write w, int limit = 2000);
    int start;
    start = cycle;
    while (!w.ok_seen && cycle - start < limit) step();
    if (!w.ok_seen) fail($sformatf("write uid %0d never completed", w.uid));
  endtask

  task automatic wait_allocated(oe_wburst b, int limit = 2000);
    int start;
    start = cycle;
    while (b.ops.size() < b.lines.size() && cycle - start < limit) step();
    if (b.ops.size() < b.lines.size())
      fail($sformatf("write burst uid %0d never allocated", b.uid));
  endtask

  function automatic void announce(string name);
    $display("cycle %0d: %s", cycle, name);
  endfunction

  // DIRECTED: COMMIT RATE
  // Every write of one stream holds an OK completion before the credit opens, so the
  // picks must come one per cycle.
  task automatic test_rate_burst();
    oe_wburst bursts[$];
    int       first;
    int       last;
    int       count;
    real      rate;
    announce("commit rate, all completions present");
    knobs_quiet();
    credit_force = 0;
    for (int k = 0; k < NW; k += 4) begin
      longint lines[$];
      for (int m = k; m < k + 4 && m < NW; m++) lines.push_back(pick_line());
      bursts.push_back(dir_aw(0, 1'b0, lines));
    end
    foreach (bursts[k]) wait_allocated(bursts[k]);
    foreach (bursts[k]) foreach (bursts[k].ops[m]) wait_until_ok(bursts[k].ops[m]);
    credit_force = 1;
    first = -1;
    last  = -1;
    count = 0;
    while (count < NW && cycle < 1_000_000) begin
      step();
      if (commit_now) begin
        if (first < 0) first = cycle;
        last = cycle;
        count++;
      end
      if (first >= 0 && cycle - first > 4 * NW) break;
    end
    rate = (count > 0) ? real'(count) / real'(last - first + 1) : 0.0;
    $display("RESULT oe_commit_rate_one_stream %0.3f lines/cycle (%0d commits in %0d cycles)",
             rate, count, last - first + 1);
    if (count != NW || last - first + 1 != NW) begin
      fail($sformatf(
           "commit rate: %0d commits in %0d cycles, expected one per cycle", count, last - first + 1
           ));
    end
    wait_idle("rate burst");
  endtask

  // DIRECTED: STREAMING RATE
  task automatic test_rate_stream();
    int  start_count;
    int  window;
    real rate;
    announce("commit rate, streaming");
    knobs_quiet();
    gen_enable     = 1;
    p_aw           = 100;
    active_streams = 1;
    lat_min        = 5;
    lat_max        = 40;
    lowest_tag     = 0;
    step(500);
    window      = 2000;
    start_count = commits_total;
    step(window);
    rate = real'(commits_total - start_count) / real'(window);
    $display(
        "RESULT oe_commit_rate_streaming %0.3f lines/cycle (one stream, completion latency %0d to %0d)",
        rate, lat_min, lat_max);
    gen_enable = 0;
    wait_idle("rate stream");
  endtask

  // DIRECTED: ALLOCATION AGAINST RETIRE
  // Write B of the stream allocates in the pick cycle, the retire cycle or the cycle after
  // of write A on the same line, then A's tag is reused by a younger write.
  task automatic test_alloc_at_retire();
    announce("allocation at retire");
    for (int offset = 0; offset < 3; offset++) begin
      oe_wburst a;
      oe_wburst b;
      oe_wburst c;
      longint   line;
      knobs_quiet();
      credit_force = 0;
      line = pick_line();
      a    = dir_aw(1 % NS, 1'b0, {line});
      wait_allocated(a);
      if (a.ops.size() < a.lines.size()) return;
      wait_until_ok(a.ops[0]);
      step(2);
      credit_force = 1;
      if (offset > 0) step(offset);
      b = dir_aw(1 % NS, 1'b0, {line});
      wait_allocated(b);
      if (b.ops.size() < b.lines.size()) return;
      c = dir_aw(1 % NS, 1'b0, {pick_line()});
      wait_allocated(c);
      if (c.ops.size() < c.lines.size()) return;
      wait_idle("allocation at retire");
      if (!b.ops[0].committed || !c.ops[0].committed)
        fail("writes after the retire did not commit");
    end
  endtask

  // DIRECTED: ALLOCATION AGAINST DROP
  // Write A of stream 4 waits behind write X of stream 3 on line L and is aborted by the
  // failure of F. Once X commits, A is dropped in the cycle write B of stream 4 allocates
  // on line L.
  task automatic test_alloc_at_drop();
    announce("allocation at drop");
    for (int offset = 0; offset < 2; offset++) begin
      oe_wburst x;
      oe_wburst f;
      oe_wburst a;
      oe_wburst b;
      longint   line;
      int       start;
      knobs_quiet();
      bcast_min = 3;
      line      = pick_line();
      x         = dir_aw(3 % NS, 1'b0, {line});
      x.hold_completion = 1;
      f         = dir_aw(4 % NS, 1'b0, {pick_line()});
      f.hold_completion = 1;
      wait_allocated(x);
      if (x.ops.size() < x.lines.size()) return;
      wait_allocated(f);
      if (f.ops.size() < f.lines.size()) return;
      wait_until_sent(x.ops[0]);
      wait_until_sent(f.ops[0]);
      a           = dir_aw(4 % NS, 1'b0, {line});
      a.hold_drop = 1;
      wait_allocated(a);
      if (a.ops.size() < a.lines.size()) return;
      f.ops[0].force_status    = 0;
      f.ops[0].hold_completion = 0;
      start = cycle;
      while (!a.ops[0].aborted && cycle - start < 100) step();
      if (!a.ops[0].aborted) fail("write behind the failure was not aborted");
      step(2);
      contained[4 % NS] = 0;
      x.ops[0].hold_completion = 0;
      start = cycle;
      while ((!x.ops[0].retired || oe_wt_blocked[a.ops[0].tag]) && cycle - start < 200) step();
      a.ops[0].hold_drop = 0;
      if (offset > 0) step(offset);
      b = dir_aw(4 % NS, 1'b0, {line});
      wait_idle("allocation at drop");
      if (!a.ops[0].dropped) fail("aborted write was not dropped");
      if (b.ops.size() == 0 || !b.ops[0].committed) fail("write after the drop did not commit");
    end
  endtask

  // DIRECTED: SNAPSHOT AGAINST COMPLETION
  // The completion of write W is swept across the cycles around the fence snapshot of a
  // strict read of the same stream.
  task automatic test_snapshot_at_completion();
    announce("snapshot at completion");
    for (int offset = 0; offset < 8; offset++) begin
      oe_wburst w;
      oe_rburst r;
      knobs_quiet();
      w = dir_aw(5 % NS, 1'b0, {pick_line()});
      w.hold_completion = 1;
      wait_allocated(w);
      if (w.ops.size() < w.lines.size()) return;
      wait_until_sent(w.ops[0]);
      w_cmp_cycle[w.ops[0].tag] = cycle + 1 + offset;
      w.ops[0].hold_completion  = 0;
      r = dir_ar(5 % NS, 1'b0, {pick_line()});
      wait_idle("snapshot at completion");
      if (!r.released || r.release_err)
        fail("strict read after a completing write not released cleanly");
    end
  endtask

  // DIRECTED: LOOKUP AGAINST A LEAVING TAIL
  task automatic test_lookup_at_leave();
    // a read tail releases while a write on its line allocates
    announce("lookup at tail leave");
    for (int offset = 0; offset < 4; offset++) begin
      oe_rburst r;
      longint   line;
      int       start;
      knobs_quiet();
      line        = pick_line();
      r           = dir_ar(6 % NS, 1'b1, {line});
      r.hold_data = 1;
      start = cycle;
      while ((r.ops.size() == 0 || !r.ops[0].sent) && cycle - start < 100) step();
      if (r.ops.size() == 0) begin
        fail("relaxed read never allocated");
        return;
      end
      r_data_cycle[r.ops[0].tag] = cycle + 1 + offset;
      r.ops[0].hold_data         = 0;
      void'(dir_aw(6 % NS, 1'b0, {line}));
      wait_idle("lookup at read release");
    end
    // a write tail retires while a read on its line allocates
    for (int offset = 0; offset < 6; offset++) begin
      oe_wburst w;
      longint   line;
      knobs_quiet();
      credit_force = 0;
      line         = pick_line();
      w            = dir_aw(6 % NS, 1'b0, {line});
      wait_allocated(w);
      if (w.ops.size() < w.lines.size()) return;
      wait_until_ok(w.ops[0]);
      void'(dir_ar(6 % NS, 1'b1, {line}));
      step(offset);
      credit_force = 1;
      wait_idle("lookup at write retire");
    end
  endtask

  // DIRECTED: ERROR COMPLETION AND FENCE
  // Write F fails while a younger relaxed write Y holds an OK completion and a strict read
  // R waits on F. Y must be aborted, and R released only with err after the broadcast.
  task automatic test_error_keeps_fence();
    announce("error completion keeps fence");
    for (int variant = 0; variant < 2; variant++) begin
      oe_wburst f;
      oe_wburst y;
      oe_rburst r;
      int       fail_cycle;
      knobs_quiet();
      credit_force = 0;
      bcast_min    = 8;
      bcast_max    = 12;
      f            = dir_aw(7 % NS, 1'b0, {pick_line()});
      f.hold_completion = 1;
      wait_allocated(f);
      if (f.ops.size() < f.lines.size()) return;
      wait_until_sent(f.ops[0]);
      y = dir_aw(7 % NS, 1'b1, {pick_line()});
      wait_allocated(y);
      if (y.ops.size() < y.lines.size()) return;
      wait_until_ok(y.ops[0]);
      r = dir_ar(7 % NS, 1'b0, {pick_line()});
      step(20);
      if (r.released) fail("strict read released while an older write had no completion");
      if (variant == 0) begin
        f.ops[0].force_status    = 0;
        f.ops[0].hold_completion = 0;
        w_cmp_cycle[f.ops[0].tag] = cycle + 1;
      end else begin
        // a failure before the completion, which then arrives OK
        f.ops[0].fail_request    = 1;
        f.ops[0].force_status    = 1;
        f.ops[0].hold_completion = 0;
        w_cmp_cycle[f.ops[0].tag] = cycle + 4;
      end
      // the credit opens once the failure counts, so Y can only be picked under the hold
      fail_cycle = cycle + 1;
      step(1);
      credit_force = 1;
      wait_idle("error keeps fence");
      if (y.ops[0].committed) fail("relaxed write committed after an older failure");
      if (!r.released || !r.release_err)
        fail("fenced read not released with err after the failure");
      if (r.released && r.release_cycle <= fail_cycle + bcast_min) begin
        fail("fenced read released before the abort broadcast");
      end
    end
  endtask

  // DIRECTED: FAILURE GAP
  // Write F fails in cycle D while younger writes of its stream hold OK completions: a
  // relaxed Y, a strict S, or both. The response credit opens in cycle D+offset. A pick in
  // D or earlier may still commit Y. From D+1 the stream is held, F's abort acknowledge
  // waits for its broadcast, and neither Y nor S commits.
  task automatic test_failure_gap();
    announce("failure gap");
    for (int variant = 0; variant < 3; variant++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        oe_wburst  f;
        oe_wburst  y;
        oe_wburst  st;
        oe_failure record;
        int        fail_cycle;
        knobs_quiet();
        credit_force = 0;
        bcast_min    = 2;
        bcast_max    = 2;
        y            = null;
        st           = null;
        f = dir_aw(10 % NS, 1'b0, {pick_line()});
        f.hold_completion = 1;
        wait_allocated(f);
        if (f.ops.size() < f.lines.size()) return;
        wait_until_sent(f.ops[0]);
        if (variant != 1) y = dir_aw(10 % NS, 1'b1, {pick_line()});
        if (variant != 0) st = dir_aw(10 % NS, 1'b0, {pick_line()});
        if (y != null) begin
          wait_allocated(y);
          if (y.ops.size() < y.lines.size()) return;
          wait_until_ok(y.ops[0]);
        end
        if (st != null) begin
          wait_allocated(st);
          if (st.ops.size() < st.lines.size()) return;
          wait_until_ok(st.ops[0]);
        end
        f.ops[0].force_status     = 0;
        f.ops[0].hold_completion  = 0;
        w_cmp_cycle[f.ops[0].tag] = cycle + 2;
        fail_cycle                = cycle + 2;
        step(1 + offset);
        credit_force = 1;
        wait_idle("failure gap");
        record = null;
        foreach (model.failures[10%NS][k]) begin
          if (model.failures[10%NS][k].write == f.ops[0]) record = model.failures[10%NS][k];
        end
        if (record == null || record.fail_cycle != fail_cycle) begin
          fail($sformatf("failure gap: write F did not fail in cycle %0d", fail_cycle));
          continue;
        end
        if (f.ops[0].committed || f.ops[0].ack_cycle <= record.broadcast_cycle + 1) begin
          fail($sformatf(
               "failure gap: F acknowledged in cycle %0d, broadcast in cycle %0d",
               f.ops[0].ack_cycle,
               record.broadcast_cycle
               ));
        end
        if (y != null && y.ops[0].committed && y.ops[0].ack_cycle > fail_cycle + 1) begin
          fail($sformatf(
               "failure gap: relaxed Y committed in cycle %0d after F failed in cycle %0d",
               y.ops[0].ack_cycle,
               fail_cycle
               ));
        end
        if (st != null && st.ops[0].committed) begin
          fail($sformatf("failure gap: strict S committed after F failed in cycle %0d", fail_cycle
               ));
        end
        $display("  variant %0d offset %0d: Y %0s, S %0s", variant, offset,
                 (y == null) ? "none" : (y.ops[0].committed ? "committed" : "aborted"),
                 (st == null) ? "none" : (st.ops[0].committed ? "committed" : "aborted"));
      end
    end
  endtask

  // DIRECTED: SECOND FAILURE IN A STREAM
  // W0, W1 and W2 of one stream, oldest first, wait for their completions. W2 fails in
  // cycle 0, W0 in cycle 1 (an error completion or a failure while waiting) and W1
  // completes OK in cycle 2. W2's broadcast marks nothing, so W1 loses its commit only
  // through W0's broadcast, and the stream must stay held until that one has gone too.
  task automatic test_second_failure();
    announce("second failure in a stream");
    for (int variant = 0; variant < 4; variant++) begin
      oe_wburst  b[3];
      oe_write   w[3];
      oe_failure record[3];
      bit        w1_relaxed;
      bit        w0_while_waiting;
      int        start;
      knobs_quiet();
      bcast_min        = 2;
      bcast_max        = 2;
      w1_relaxed       = (variant % 2) == 0;
      w0_while_waiting = variant >= 2;
      for (int k = 0; k < 3; k++) begin
        b[k] = dir_aw(11 % NS, (k == 1) ? w1_relaxed : 1'b0, {pick_line()});
        b[k].hold_completion = 1;
      end
      for (int k = 0; k < 3; k++) begin
        wait_allocated(b[k]);
        if (b[k].ops.size() < b[k].lines.size()) return;
        w[k] = b[k].ops[0];
        wait_until_sent(w[k]);
      end
      start = cycle + 1;
      w[2].force_status     = 0;
      w[2].hold_completion  = 0;
      w_cmp_cycle[w[2].tag] = start;
      w[1].force_status     = 1;
      w[1].hold_completion  = 0;
      w_cmp_cycle[w[1].tag] = start + 2;
      if (!w0_while_waiting) begin
        w[0].force_status     = 0;
        w[0].hold_completion  = 0;
        w_cmp_cycle[w[0].tag] = start + 1;
      end
      step(1);
      if (w0_while_waiting) begin
        w[0].fail_request     = 1;
        w[0].force_status     = 1;
        w[0].hold_completion  = 0;
        w_cmp_cycle[w[0].tag] = start + 6;
      end
      wait_idle("second failure in a stream");
      for (int k = 0; k < 3; k++) begin
        record[k] = null;
        foreach (model.failures[11%NS][m]) begin
          if (model.failures[11%NS][m].write == w[k]) record[k] = model.failures[11%NS][m];
        end
      end
      if (record[2] == null || record[2].fail_cycle != start || record[0] == null
          || record[0].fail_cycle != start + 1 || record[1] != null) begin
        fail("second failure: failures not in cycles 0 and 1 as planned");
        continue;
      end
      if (w[1].committed) fail($sformatf("second failure: W1 (relaxed %0b) committed", w1_relaxed));
      if (w[0].committed || w[2].committed) fail("second failure: a failed write committed");
      if (w[0].ack_cycle <= record[0].broadcast_cycle + 1) begin
        fail($sformatf(
             "second failure: W0 acknowledged in cycle %0d, its broadcast in cycle %0d",
             w[0].ack_cycle,
             record[0].broadcast_cycle
             ));
      end
      if (w[1].ack_cycle <= record[0].broadcast_cycle + 1) begin
        fail($sformatf(
             "second failure: W1 acknowledged in cycle %0d, W0's broadcast in cycle %0d",
             w[1].ack_cycle,
             record[0].broadcast_cycle
             ));
      end
    end
  endtask

  // DIRECTED: ID ORDER
  // A strict read waits on its fence while a younger burst of its AXI ID, with more lines
  // than there are read tags, is accepted: relaxed on the same stream, then strict on another
  // stream with no writes. Released first, the younger burst would hold every tag while the
  // read tracker keeps its data back for the older one.
  task automatic test_id_order();
    announce("read release in ID order");
    for (int variant = 0; variant < 2; variant++) begin
      oe_wburst w;
      oe_rburst older;
      oe_rburst younger;
      longint   lines[$];
      knobs_quiet();
      w = dir_aw(8 % NS, 1'b0, {pick_line()});
      w.hold_completion = 1;
      wait_allocated(w);
      if (w.ops.size() < w.lines.size()) return;
      wait_until_sent(w.ops[0]);
      older = dir_ar(8 % NS, 1'b0, {pick_line()}, 77);
      for (int k = 0; k < NR + 2; k++) lines.push_back(pick_line());
      younger = dir_ar((variant == 0) ? 8 % NS : 9 % NS, variant == 0, lines, 77);
      step(40);
      if (younger.released) fail("read burst released ahead of an older burst of its ID");
      w.ops[0].hold_completion  = 0;
      w_cmp_cycle[w.ops[0].tag] = cycle + 1;
      wait_idle("read release in ID order");
      if (!older.released || !younger.released || younger.release_cycle <= older.release_cycle) begin
        fail("read bursts of one ID not released in acceptance order");
      end
    end
  endtask

  // RANDOM TRAFFIC
  function automatic void random_profile(string name);
    knobs_quiet();
    gen_enable    = 1;
    lowest_tag    = 0;
    credit_force  = -1;
    reenable_auto = 1;
    bcast_min     = 1;
    bcast_max     = 12;
    case (name)
      "broad": begin
        p_aw = 45;
        p_ar = 45;
        p_split = 90;
        p_rsplit = 90;
        p_send = 70;
        p_relaxed = 20;
        p_accept_err = 2;
        p_cmp_err = 4;
        p_fail_wait = 20;
        p_credit = 90;
        active_streams = 8;
        line_pool = 4096;
        lat_min = 2;
        lat_max = 40;
        rd_lat_min = 2;
        rd_lat_max = 30;
        data_max = 8;
        id_pool = 8;
      end
      "hazard": begin
        p_aw = 40;
        p_ar = 50;
        p_split = 80;
        p_rsplit = 80;
        p_send = 50;
        p_relaxed = 30;
        p_accept_err = 2;
        p_cmp_err = 8;
        p_fail_wait = 20;
        p_credit = 80;
        active_streams = 3;
        line_pool = 8;
        lat_min = 1;
        lat_max = 20;
        rd_lat_min = 1;
        rd_lat_max = 20;
        data_max = 4;
        id_pool = 4;
      end
      "errors": begin
        p_aw = 50;
        p_ar = 30;
        p_split = 90;
        p_rsplit = 90;
        p_send = 80;
        p_relaxed = 25;
        p_accept_err = 5;
        p_cmp_err = 40;
        p_fail_wait = 200;
        p_credit = 70;
        active_streams = 4;
        line_pool = 64;
        lat_min = 2;
        lat_max = 30;
        rd_lat_min = 2;
        rd_lat_max = 20;
        data_max = 6;
        reenable_min = 5;
        reenable_max = 60;
        id_pool = 4;
      end
      "fences": begin
        p_aw = 30;
        p_ar = 70;
        p_split = 100;
        p_rsplit = 100;
        p_send = 100;
        p_relaxed = 5;
        p_accept_err = 0;
        p_cmp_err = 2;
        p_fail_wait = 10;
        p_credit = 95;
        active_streams = 2;
        line_pool = 0;
        lat_min = 40;
        lat_max = 160;
        rd_lat_min = 2;
        rd_lat_max = 10;
        data_max = 2;
        id_pool = 2;
      end
      "ids": begin
        p_aw = 30;
        p_ar = 70;
        p_split = 100;
        p_rsplit = 100;
        p_send = 100;
        p_relaxed = 40;
        p_accept_err = 3;
        p_cmp_err = 2;
        p_fail_wait = 10;
        p_credit = 95;
        active_streams = 3;
        line_pool = 0;
        max_lines = 12;
        lat_min = 20;
        lat_max = 120;
        rd_lat_min = 2;
        rd_lat_max = 10;
        data_max = 2;
        id_pool = 2;
      end
      default: begin
        p_aw = 60;
        p_ar = 60;
        p_split = 100;
        p_rsplit = 100;
        p_send = 100;
        p_relaxed = 10;
        p_credit = 100;
        active_streams = 1;
        line_pool = 32;
      end
    endcase
    line_base += 1_000_000;
  endfunction

  task automatic test_random(string name, int cycles);
    int commits;
    int aborts;
    int drops;
    int reads;
    int releases;
    int release_errs;
    int failures;
    announce({"random ", name});
    random_profile(name);
    commits      = commits_total;
    aborts       = aborts_total;
    drops        = drops_total;
    reads        = reads_total;
    releases     = releases_total;
    release_errs = release_errs_total;
    failures     = failures_total;
    step(cycles);
    gen_enable = 0;
    wait_idle({"random ", name}, 50000);
    $display("  %0d commits, %0d abort acknowledges, %0d drops, %0d failures, %0d reads",
             commits_total - commits, aborts_total - aborts, drops_total - drops,
             failures_total - failures, reads_total - reads);
    $display("  %0d read bursts released, %0d of them with err", releases_total - releases,
             release_errs_total - release_errs);
  endtask

  // RESET IN TRAFFIC
  // Reset lands at a random point of busy traffic. A write and a strict read wait to be
  // accepted in the first cycle after it, and traffic then runs to completion.
  task automatic test_reset_in_traffic();
    int first_cycle;
    oe_wburst w;
    oe_rburst r;
    announce("reset in traffic");
    for (int round = 0; round < 3; round++) begin
      random_profile("broad");
      step(urange(200, 2000));
      // at least two cycles, so the reset spans a clock edge
      reset_cycles = urange(2, 5);
      step(1);
      w           = dir_aw(0, 1'b0, {pick_line()});
      r           = dir_ar(0, 1'b0, {pick_line()});
      step(reset_cycles);
      first_cycle = cycle + 1;
      step(1);
      if (w.accept_cycle != first_cycle || r.accept_cycle != first_cycle) begin
        fail("requests not accepted in the first cycle after reset");
      end
      step(urange(200, 1000));
      gen_enable = 0;
      wait_idle("reset in traffic", 50000);
      // The traffic can fail w itself or another write of stream 0. A failure of any write of
      // stream 0 while the read still waits marks it, so only then may it leave with err.
      if (w.ops.size() == 0 || !r.released || (w.ops[0].committed == w.ops[0].failed)
          || (r.release_err && !failed_between(
              0, r.accept_cycle, r.release_cycle
          ))) begin
        fail("requests after reset did not complete cleanly");
      end
    end
  endtask

  // MAIN
  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    model     = new(NW, NR);
    line_base = 64'h100_0000;
    knobs_quiet();

    fe_all_wburst_alloc = '0;
    fe_all_wr_alloc     = '0;
    fe_all_rburst_alloc = '0;
    fe_all_rd_alloc     = '0;
    wt_oe_cmp_ok_vec    = '0;
    wt_oe_abort_ack_vec = '0;
    wt_oe_drop_retire   = '0;
    rt_oe_release       = '0;
    fp_oe_ack_credit_ok = 1'b0;
    cu_oe_hold          = '0;
    cu_all_abort        = '0;
    last_cmp_ok         = '0;
    last_abort_ack      = '0;
    last_hold           = '0;
    last_credit         = 1'b0;
    last_alloc_stream   = -1;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    test_rate_burst();
    test_rate_stream();
    test_alloc_at_retire();
    test_alloc_at_drop();
    test_snapshot_at_completion();
    test_lookup_at_leave();
    test_error_keeps_fence();
    test_failure_gap();
    test_second_failure();
    test_id_order();
    `include "dv/unit/order_engine/tb_order_engine_fence_cases.svh"
    `include "dv/unit/order_engine/tb_order_engine_dead_cases.svh"

    if (cov_alloc_retire == 0) fail("no allocation in the retire cycle of its stream");
    if (cov_alloc_pick == 0) fail("no allocation in the pick cycle of its stream");
    if (cov_alloc_drop == 0) fail("no allocation in the drop cycle of its stream");
    if (cov_snapshot_complete == 0) fail("no fence snapshot in a completion cycle");
    if (cov_lookup_tail_leaves == 0) fail("no lookup in the cycle its tail leaves");
    if (cov_fence_err_release == 0) fail("no fenced read released with err after a failure");

    test_random("broad", cycles);
    test_reset_in_traffic();
    test_random("hazard", cycles);
    test_random("errors", cycles);
    test_random("fences", cycles / 2);
    test_random("ids", cycles / 2);

    $display("COVER alloc_at_retire %0d alloc_at_pick %0d alloc_at_drop %0d", cov_alloc_retire,
             cov_alloc_pick, cov_alloc_drop);
    $display("COVER snapshot_at_completion %0d lookup_at_tail_leave %0d fence_err_release %0d",
             cov_snapshot_complete, cov_lookup_tail_leaves, cov_fence_err_release);
    $display("COVER same_cycle_line %0d fence_queue_full %0d abort_marks %0d", cov_same_cycle_line,
             cov_fence_full, cov_abort_marks);
    $display("commits %0d, cycles %0d", commits_total, cycle);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
    end
    $finish;
  end

endmodule
