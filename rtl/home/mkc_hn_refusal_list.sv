// One tracker pool of the ingress: free trackers, port reserves, refusals in order and grants.
module mkc_hn_refusal_list
  import mkc_fabric_pkg::*;
#(
  parameter int unsigned PORTS       = 5,
  parameter int unsigned TRACKERS    = 64,
  parameter bit          RESERVES    = 1'b1,  // tracker p is the reserve of port p
  parameter int unsigned ORDER_DEPTH = 32,    // refusal order across ports
  localparam int unsigned INDEX_W    = $clog2(TRACKERS),
  localparam int unsigned PORT_SEL_W = (PORTS > 1) ? $clog2(PORTS) : 1,
  localparam int unsigned COUNT_W    = $clog2(TRACKERS + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [TRACKERS-1:0]   freed,         // back from a transaction this cycle

  // NEW REQUESTS
  output logic                  accept_ok_q,   // a free tracker and no refusal waiting
  output logic [INDEX_W-1:0]    candidate_q,
  input  logic                  accept,        // a new request takes the candidate

  // REFUSALS AND RESENDS
  input  logic                  refuse,
  input  logic [PORT_SEL_W-1:0] refuse_port,
  input  logic                  resend,        // takes the head of the port's reserved trackers
  input  logic [PORT_SEL_W-1:0] resend_port,
  output logic [INDEX_W-1:0]    reserved_head_q [PORTS],
  output logic [COUNT_W-1:0]    granted_q [PORTS],  // grants sent and not yet resent on

  // CREDIT GRANTS
  output logic [PORTS-1:0]      ungranted_q,   // a refusal with its tracker waits for its grant
  input  logic [PORTS-1:0]      grant_taken,

  // LINK RESET
  input  logic                  drop,          // forget every refusal of the port
  input  logic [PORT_SEL_W-1:0] drop_port
);

  localparam int unsigned WAIT_W = TAG_W + 1;  // a port has one refusal per tag at most
  localparam int unsigned ORDER_PTR_W = (ORDER_DEPTH > 1) ? $clog2(ORDER_DEPTH) : 1;
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned FIRST_SHARED = RESERVES ? PORTS : 0;
  localparam bit ORDERED = (PORTS > 1);

  localparam logic [TRACKERS-1:0] SHARED = {TRACKERS{1'b1}} << FIRST_SHARED;

  // STATE
  logic [TRACKERS-1:0]   free_q;                  // shared trackers in the pool
  logic [TRACKERS-1:0]   reserved_q;              // given to a refusal, resend not yet taken
  logic [PORT_SEL_W-1:0] owner_q [TRACKERS];
  logic [INDEX_W-1:0]    next_q [TRACKERS];       // reserved trackers of a port, oldest first
  logic [PORTS-1:0]      reserve_free_q;
  logic [INDEX_W-1:0]    head_q [PORTS];
  logic [INDEX_W-1:0]    tail_q [PORTS];
  logic [COUNT_W-1:0]    length_q [PORTS];
  logic [COUNT_W-1:0]    granted_count_q [PORTS];
  logic [WAIT_W-1:0]     tokens_q [PORTS];        // waiting refusals with a place in the order
  logic [WAIT_W-1:0]     untokened_q [PORTS];     // waiting refusals taken while the order was full
  logic [ORDER_LEVEL_W-1:0] ghosts_q [PORTS];     // order places of refusals served by a reserve
  logic [PORT_SEL_W-1:0] order_q [ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_read_q;
  logic [ORDER_PTR_W-1:0] order_write_q;
  logic [ORDER_LEVEL_W-1:0] order_level_q;
  logic                  overflow_q;              // new waiting refusals go untokened
  logic                  candidate_valid_q;

  function automatic logic [ORDER_PTR_W-1:0] order_advance(logic [ORDER_PTR_W-1:0] ptr);
    return (ptr == ORDER_PTR_W'(ORDER_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // FREE TRACKERS
  logic [TRACKERS-1:0] pool;
  logic                first_valid;
  logic [TRACKERS-1:0] first_onehot;
  logic [INDEX_W-1:0]  first_index;

  assign pool = free_q | (freed & SHARED);

  mkc_find_first #(
    .N(TRACKERS)
  ) u_first (
    .req_i    (pool),
    .valid_o  (first_valid),
    .onehot_o (first_onehot),
    .index_o  (first_index)
  );

  // RESERVES
  // A port's reserve goes to its oldest waiting refusal, or at once to a new refusal of the
  // port when none waits.
  logic [PORTS-1:0] drop_hit;
  logic [PORTS-1:0] waiting;
  logic [PORTS-1:0] reserve_avail;
  logic [PORTS-1:0] reserve_old;
  logic [PORTS-1:0] reserve_new;
  logic [PORTS-1:0] old_tokened;

  for (genvar p = 0; p < PORTS; p++) begin : g_reserve
    assign drop_hit[p] = drop & (drop_port == PORT_SEL_W'(p));
    assign waiting[p]  = (tokens_q[p] != '0) | (untokened_q[p] != '0);

    if (RESERVES) begin : g_on
      assign reserve_avail[p] = (reserve_free_q[p] | freed[p]) & ~drop_hit[p];
    end else begin : g_off
      assign reserve_avail[p] = 1'b0;
    end

    assign reserve_old[p] = reserve_avail[p] & waiting[p];
    assign reserve_new[p] = reserve_avail[p] & ~waiting[p] & refuse &
                            (refuse_port == PORT_SEL_W'(p));
    assign old_tokened[p] = reserve_old[p] & (tokens_q[p] != '0);
  end

  // ORDER HEAD
  // The head of the order is the oldest waiting refusal of the pool unless it is a ghost: a
  // refusal that its port's reserve has served, or one dropped by a link reset.
  logic                  order_valid;
  logic [PORT_SEL_W-1:0] head_port;
  logic                  head_ghost;
  logic                  head_live;

  assign order_valid = ORDERED & (order_level_q != '0);
  assign head_port   = order_q[order_read_q];
  assign head_ghost  = order_valid & ((ghosts_q[head_port] != '0) | old_tokened[head_port] |
                                      drop_hit[head_port]);
  assign head_live   = order_valid & ~head_ghost;

  // SHARED TRACKERS
  // One shared tracker per cycle goes to the head of the order. Refusals taken while the
  // order was full are served after it has drained, in turn across ports.
  logic [PORTS-1:0]      untokened_request;
  logic                  untokened_valid;
  logic [PORTS-1:0]      unused_untokened_grant;
  logic [PORT_SEL_W-1:0] untokened_port;
  logic                  serve_token;
  logic                  serve_untokened;
  logic                  serve;
  logic [PORT_SEL_W-1:0] serve_port;

  for (genvar p = 0; p < PORTS; p++) begin : g_untokened
    assign untokened_request[p] = (untokened_q[p] != '0) & ~reserve_old[p] & ~drop_hit[p];
  end

  if (PORTS > 1) begin : g_untokened_pick
    mkc_rr_arbiter #(
      .N(PORTS)
    ) u_untokened_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (untokened_request),
      .take_i  (serve_untokened),
      .valid_o (untokened_valid),
      .grant_o (unused_untokened_grant),
      .index_o (untokened_port)
    );
  end else begin : g_one_port
    assign untokened_valid        = untokened_request[0];
    assign unused_untokened_grant = untokened_request;
    assign untokened_port         = '0;
  end

  assign serve_token     = head_live & first_valid;
  assign serve_untokened = ~order_valid & untokened_valid & first_valid;
  assign serve           = serve_token | serve_untokened;
  assign serve_port      = serve_token ? head_port : untokened_port;

  // NEW WAITING REFUSALS
  logic wait_new;
  logic order_room;
  logic push_token;
  logic push_untokened;
  logic pop_order;

  assign wait_new       = refuse & ~reserve_new[refuse_port];
  assign order_room     = ORDERED & ~overflow_q & (order_level_q != ORDER_LEVEL_W'(ORDER_DEPTH));
  assign push_token     = wait_new & order_room;
  assign push_untokened = wait_new & ~order_room;
  assign pop_order      = head_ghost | serve_token;

  // LIST PUSHES AND POPS
  logic [PORTS-1:0]   push;
  logic [INDEX_W-1:0] push_index [PORTS];
  logic [PORTS-1:0]   pop;

  for (genvar p = 0; p < PORTS; p++) begin : g_push
    assign push[p]       = reserve_old[p] | reserve_new[p] | (serve & (serve_port == PORT_SEL_W'(p)));
    assign push_index[p] = (reserve_old[p] | reserve_new[p]) ? INDEX_W'(p) : first_index;
    assign pop[p]        = resend & (resend_port == PORT_SEL_W'(p));
  end

  // PER-PORT STATE
  logic [WAIT_W-1:0] tokens_d [PORTS];
  logic [WAIT_W-1:0] untokened_d [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [ORDER_LEVEL_W-1:0] ghosts_d;
    logic [COUNT_W-1:0]       length_d;
    logic [COUNT_W-1:0]       granted_d;
    logic                     refuse_here;
    logic                     serve_here;

    assign refuse_here = refuse & (refuse_port == PORT_SEL_W'(p));
    assign serve_here  = serve & (serve_port == PORT_SEL_W'(p));

    always_comb begin
      tokens_d[p]    = tokens_q[p];
      untokened_d[p] = untokened_q[p];
      ghosts_d       = ghosts_q[p];
      if (drop_hit[p]) begin
        ghosts_d       = ghosts_q[p] + ORDER_LEVEL_W'(tokens_q[p]);
        tokens_d[p]    = '0;
        untokened_d[p] = '0;
      end else begin
        if (old_tokened[p]) begin
          tokens_d[p] = tokens_d[p] - 1'b1;
          ghosts_d    = ghosts_d + 1'b1;
        end else if (reserve_old[p]) begin
          untokened_d[p] = untokened_d[p] - 1'b1;
        end
        if (serve_here && serve_token) begin
          tokens_d[p] = tokens_d[p] - 1'b1;
        end
        if (serve_here && serve_untokened) begin
          untokened_d[p] = untokened_d[p] - 1'b1;
        end
        if (refuse_here && push_token) begin
          tokens_d[p] = tokens_d[p] + 1'b1;
        end
        if (refuse_here && push_untokened) begin
          untokened_d[p] = untokened_d[p] + 1'b1;
        end
      end
      if (head_ghost && (head_port == PORT_SEL_W'(p))) begin
        ghosts_d = ghosts_d - 1'b1;
      end
    end

    always_comb begin
      length_d  = length_q[p] + COUNT_W'(push[p]) - COUNT_W'(pop[p]);
      granted_d = granted_count_q[p] + COUNT_W'(grant_taken[p]) - COUNT_W'(pop[p]);
      if (drop_hit[p]) begin
        length_d  = '0;
        granted_d = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tokens_q[p]        <= '0;
        untokened_q[p]     <= '0;
        ghosts_q[p]        <= '0;
        length_q[p]        <= '0;
        granted_count_q[p] <= '0;
        head_q[p]          <= '0;
        tail_q[p]          <= '0;
        ungranted_q[p]     <= 1'b0;
      end else begin
        tokens_q[p]        <= tokens_d[p];
        untokened_q[p]     <= untokened_d[p];
        ghosts_q[p]        <= ghosts_d;
        length_q[p]        <= length_d;
        granted_count_q[p] <= granted_d;
        ungranted_q[p]     <= (length_d != granted_d);
        if (push[p]) begin
          tail_q[p] <= push_index[p];
        end
        if (pop[p] && length_q[p] > COUNT_W'(1)) begin
          head_q[p] <= next_q[head_q[p]];
        end else if (push[p] && (length_q[p] == COUNT_W'(pop[p]))) begin
          head_q[p] <= push_index[p];
        end
      end
    end

    if (RESERVES) begin : g_reserve_free
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reserve_free_q[p] <= 1'b1;
        end else if (drop_hit[p]) begin
          reserve_free_q[p] <= reserve_free_q[p] | reserved_q[p] | freed[p];
        end else begin
          reserve_free_q[p] <= reserve_avail[p] & ~reserve_old[p] & ~reserve_new[p];
        end
      end
    end else begin : g_no_reserve_free
      logic unused_reserve_free;

      assign reserve_free_q[p]   = 1'b0;
      assign unused_reserve_free = reserve_free_q[p];
    end

    assign reserved_head_q[p] = head_q[p];
    assign granted_q[p]       = granted_count_q[p];
  end

  // RESERVED TRACKERS
  // A tracker on a port's list is out of the pool until its resend takes it, or until a link
  // reset of the port releases it.
  logic [TRACKERS-1:0] released;
  logic [TRACKERS-1:0] taken;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    logic                  pushed;
    logic [PORT_SEL_W-1:0] pushed_port;
    logic                  linked;
    logic [INDEX_W-1:0]    linked_next;
    logic                  popped;

    always_comb begin
      pushed      = 1'b0;
      pushed_port = '0;
      linked      = 1'b0;
      linked_next = '0;
      popped      = 1'b0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (push[p] && (push_index[p] == INDEX_W'(t))) begin
          pushed      = 1'b1;
          pushed_port = PORT_SEL_W'(p);
        end
        if (push[p] && (length_q[p] != '0) && (tail_q[p] == INDEX_W'(t))) begin
          linked      = 1'b1;
          linked_next = push_index[p];
        end
        if (pop[p] && (head_q[p] == INDEX_W'(t))) begin
          popped = 1'b1;
        end
      end
    end

    assign released[t] = drop & reserved_q[t] & (owner_q[t] == drop_port);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_q[t] <= 1'b0;
        owner_q[t]    <= '0;
        next_q[t]     <= '0;
      end else begin
        if (pushed) begin
          reserved_q[t] <= 1'b1;
          owner_q[t]    <= pushed_port;
        end else if (popped || released[t]) begin
          reserved_q[t] <= 1'b0;
        end
        if (linked) begin
          next_q[t] <= linked_next;
        end
      end
    end
  end

  // FREE VECTOR AND CANDIDATE
  // Only one tracker leaves the free vector per cycle, because a new request is accepted
  // only while no refusal waits and the shared tracker is served only to a waiting one.
  logic [TRACKERS-1:0] candidate_onehot;
  logic [TRACKERS-1:0] base;
  logic                base_valid;
  logic [TRACKERS-1:0] unused_base_onehot;
  logic [INDEX_W-1:0]  base_index;
  logic                second_valid;
  logic [TRACKERS-1:0] unused_second_onehot;
  logic [INDEX_W-1:0]  second_index;
  logic [TRACKERS-1:0] free_d;
  logic                candidate_valid_d;
  logic                waiting_any_d;
  logic                untokened_any_d;

  always_comb begin
    candidate_onehot = '0;
    candidate_onehot[candidate_q] = candidate_valid_q;
  end

  assign taken = serve ? first_onehot : '0;
  assign base  = (pool & ~taken) | (released & SHARED);

  mkc_find_first #(
    .N(TRACKERS)
  ) u_base (
    .req_i    (base),
    .valid_o  (base_valid),
    .onehot_o (unused_base_onehot),
    .index_o  (base_index)
  );

  mkc_find_first #(
    .N(TRACKERS)
  ) u_second (
    .req_i    (base & ~candidate_onehot),
    .valid_o  (second_valid),
    .onehot_o (unused_second_onehot),
    .index_o  (second_index)
  );

  assign free_d            = accept ? (base & ~candidate_onehot) : base;
  assign candidate_valid_d = accept ? second_valid : base_valid;

  always_comb begin
    waiting_any_d   = 1'b0;
    untokened_any_d = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      waiting_any_d |= (tokens_d[p] != '0) | (untokened_d[p] != '0);
      untokened_any_d |= (untokened_d[p] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q            <= SHARED;
      candidate_valid_q <= 1'b0;
      candidate_q       <= '0;
      accept_ok_q       <= 1'b0;
    end else begin
      free_q            <= free_d;
      candidate_valid_q <= candidate_valid_d;
      candidate_q       <= accept ? second_index : base_index;
      accept_ok_q       <= candidate_valid_d & ~waiting_any_d;
    end
  end

  // ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_level_q <= '0;
      overflow_q    <= 1'b0;
    end else begin
      if (push_token) begin
        order_write_q <= order_advance(order_write_q);
      end
      if (pop_order) begin
        order_read_q <= order_advance(order_read_q);
      end
      if (push_token != pop_order) begin
        order_level_q <= push_token ? order_level_q + 1'b1 : order_level_q - 1'b1;
      end
      if (push_untokened && ORDERED) begin
        overflow_q <= 1'b1;
      end else if (!untokened_any_d) begin
        overflow_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_token) begin
      order_q[order_write_q] <= refuse_port;
    end
  end

endmodule
