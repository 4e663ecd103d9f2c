// One tracker pool of the ingress: free trackers, port reserves, refusals in order and grants.
module mkc_hn_refusal_list
  import mkc_fabric_pkg::*;
#(
  parameter int unsigned PORTS    = 5,
  parameter int unsigned TRACKERS = 64,
  parameter bit          RESERVES = 1'b1,  // tracker p is the reserve of port p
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
  output logic                  refuse_ok_q,   // refusal numbers of waiting requests stay ordered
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

  // A port has one refusal per tag at most, because a new request on a refused tag is an
  // error, so a queue of one place per tag never overflows.
  localparam int unsigned DEPTH = 1 << TAG_W;
  localparam int unsigned WAIT_W = TAG_W + 1;
  localparam int unsigned SEQ_W = $clog2(PORTS * DEPTH) + 2;
  localparam int unsigned SEQ_LIMIT = (1 << (SEQ_W - 1)) - 4;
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
  logic [WAIT_W-1:0]     waiting_q [PORTS];       // refusals still without a tracker
  logic                  candidate_valid_q;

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
  // Shared trackers still in the pool while refusals wait freed before a reserve that frees
  // now, so the reserve waits until as many have been served.
  logic [PORTS-1:0] drop_hit;
  logic [PORTS-1:0] waiting;
  logic [PORTS-1:0] reserve_avail;
  logic [PORTS-1:0] reserve_ready;
  logic [PORTS-1:0] reserve_old;
  logic [PORTS-1:0] reserve_new;
  logic             serve;
  logic [COUNT_W-1:0] backlog;

  always_comb begin
    backlog = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      backlog += COUNT_W'(free_q[t]);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_reserve
    assign drop_hit[p] = drop & (drop_port == PORT_SEL_W'(p));
    assign waiting[p]  = (waiting_q[p] != '0);

    if (RESERVES) begin : g_on
      logic [COUNT_W-1:0] ahead_q;  // shared trackers to serve before this reserve

      assign reserve_avail[p] = (reserve_free_q[p] | freed[p]) & ~drop_hit[p];
      assign reserve_ready[p] = freed[p] ? (free_q == '0) : (ahead_q == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ahead_q <= '0;
        end else if (drop_hit[p]) begin
          ahead_q <= '0;
        end else if (freed[p]) begin
          ahead_q <= (backlog != '0) ? backlog - COUNT_W'(serve) : '0;
        end else if (serve && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end else begin : g_off
      assign reserve_avail[p] = 1'b0;
      assign reserve_ready[p] = 1'b0;
    end

    assign reserve_old[p] = reserve_avail[p] & reserve_ready[p] & waiting[p];
    assign reserve_new[p] = reserve_avail[p] & ~waiting[p] & refuse &
                            (refuse_port == PORT_SEL_W'(p));
  end

  // OLDEST REFUSAL
  // Each port keeps the refusal numbers of its waiting requests in a queue, so its oldest is
  // the head, or the next one when its reserve takes the head in this cycle. A freed shared
  // tracker goes to the port whose candidate has the lowest number.
  logic [PORTS-1:0]      candidate_live;
  logic                  oldest_valid;
  logic [PORT_SEL_W-1:0] oldest_port;
  logic [PORT_SEL_W-1:0] serve_port;

  for (genvar p = 0; p < PORTS; p++) begin : g_live
    assign candidate_live[p] = ~drop_hit[p] & (waiting_q[p] > WAIT_W'(reserve_old[p]));
  end

  if (ORDERED) begin : g_ordered
    localparam int unsigned PTR_W = TAG_W;

    logic [PORTS-1:0] oldest;
    logic [PTR_W-1:0] read_q [PORTS];
    logic [PTR_W-1:0] write_q [PORTS];
    logic [SEQ_W-1:0] next_number_q;
    logic [SEQ_W-1:0] last_number;  // given out last cycle
    logic [SEQ_W-1:0] candidate_number [PORTS];
    logic [PORTS-1:0] unused_oldest_onehot;
    logic [SEQ_W-1:0] oldest_number;
    logic             wait_new;

    // Numbers are compared by their difference, which is correct while the waiting numbers
    // span less than half the number space. refuse_ok_q keeps them there.
    for (genvar p = 0; p < PORTS; p++) begin : g_oldest
      logic [PORTS-1:0] beats;

      for (genvar q = 0; q < PORTS; q++) begin : g_pair
        if (q == p) begin : g_self
          assign beats[q] = 1'b1;
        end else begin : g_other
          logic [SEQ_W-1:0] difference;

          assign difference = candidate_number[p] - candidate_number[q];
          assign beats[q]   = ~candidate_live[q] | difference[SEQ_W-1];
        end
      end

      assign oldest[p] = candidate_live[p] & (&beats);
    end

    mkc_find_first #(
      .N(PORTS)
    ) u_oldest (
      .req_i    (oldest),
      .valid_o  (oldest_valid),
      .onehot_o (unused_oldest_onehot),
      .index_o  (oldest_port)
    );

    assign oldest_number = candidate_number[oldest_port];
    assign wait_new      = refuse & ~reserve_new[refuse_port];

    // NUMBER QUEUES
    // The even and odd places of a port's queue sit in two RAMs, which are read every cycle at
    // the first and second places of the next cycle. A row is never read in the cycle it is
    // written, so a number needed in the cycle after its write is taken from the counter,
    // which has moved one past it.
    assign last_number = next_number_q - 1'b1;

    for (genvar p = 0; p < PORTS; p++) begin : g_queue
      logic             push;
      logic [PTR_W-1:0] popped;
      logic [PTR_W-1:0] read_d;
      logic [PTR_W-1:0] second_d;
      logic [1:0]       fresh;
      logic [1:0]       fresh_q;  // first or second number written last cycle
      logic [SEQ_W-1:0] bank_read [2];
      logic [SEQ_W-1:0] first_number;
      logic [SEQ_W-1:0] second_number;

      assign push     = wait_new & (refuse_port == PORT_SEL_W'(p));
      assign popped   = PTR_W'(reserve_old[p]) + PTR_W'(serve & (serve_port == PORT_SEL_W'(p)));
      assign read_d   = drop_hit[p] ? write_q[p] : read_q[p] + popped;
      assign second_d = read_d + 1'b1;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q[p]  <= '0;
          write_q[p] <= '0;
        end else begin
          read_q[p] <= read_d;
          if (push && !drop_hit[p]) begin
            write_q[p] <= write_q[p] + 1'b1;
          end
        end
      end

      for (genvar b = 0; b < 2; b++) begin : g_bank
        logic             write;
        logic [PTR_W-2:0] read_address;

        assign write        = push & (int'(write_q[p][0]) == b);
        assign read_address = (int'(read_d[0]) == b) ? read_d[PTR_W-1:1] : second_d[PTR_W-1:1];

        mkc_ram_1r1w #(
          .WIDTH (SEQ_W),
          .DEPTH (DEPTH / 2)
        ) u_numbers (
          .clk       (clk),
          .wr_en_i   (write),
          .wr_addr_i (write_q[p][PTR_W-1:1]),
          .wr_data_i (next_number_q),
          .rd_en_i   (~(write && write_q[p][PTR_W-1:1] == read_address)),
          .rd_addr_i (read_address),
          .rd_data_o (bank_read[b])
        );
      end

      assign fresh[0] = push & (write_q[p] == read_d);
      assign fresh[1] = push & (write_q[p] == second_d);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fresh_q <= '0;
        end else begin
          fresh_q <= fresh;
        end
      end

      assign first_number        = fresh_q[0] ? last_number : bank_read[read_q[p][0]];
      assign second_number       = fresh_q[1] ? last_number : bank_read[~read_q[p][0]];
      assign candidate_number[p] = reserve_old[p] ? second_number : first_number;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_number_q <= '0;
        refuse_ok_q   <= 1'b0;
      end else begin
        if (wait_new) begin
          next_number_q <= next_number_q + 1'b1;
        end
        refuse_ok_q <= ~oldest_valid | ((next_number_q - oldest_number) < SEQ_W'(SEQ_LIMIT));
      end
    end
  end else begin : g_single
    assign oldest_valid = candidate_live[0];
    assign oldest_port = '0;
    assign refuse_ok_q = 1'b1;
  end

  // SHARED TRACKERS
  // One shared tracker per cycle goes to the oldest waiting refusal.
  assign serve      = oldest_valid & first_valid;
  assign serve_port = oldest_port;

  // LIST PUSHES AND POPS
  // A port can take its reserve and a shared tracker in one cycle. The reserve goes first
  // on its list, because it serves the older refusal.
  logic [PORTS-1:0]   push_reserve;
  logic [PORTS-1:0]   push_shared;
  logic [PORTS-1:0]   push;
  logic [INDEX_W-1:0] push_first [PORTS];
  logic [INDEX_W-1:0] push_last [PORTS];
  logic [PORTS-1:0]   pop;

  for (genvar p = 0; p < PORTS; p++) begin : g_push
    assign push_reserve[p] = reserve_old[p] | reserve_new[p];
    assign push_shared[p]  = serve & (serve_port == PORT_SEL_W'(p));
    assign push[p]         = push_reserve[p] | push_shared[p];
    assign push_first[p]   = push_reserve[p] ? INDEX_W'(p) : first_index;
    assign push_last[p]    = push_shared[p] ? first_index : INDEX_W'(p);
    assign pop[p]          = resend & (resend_port == PORT_SEL_W'(p));
  end

  // PER-PORT STATE
  logic [WAIT_W-1:0] waiting_d[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [COUNT_W-1:0] length_d;
    logic [COUNT_W-1:0] granted_d;
    logic               refuse_here;

    assign refuse_here = refuse & ~reserve_new[p] & (refuse_port == PORT_SEL_W'(p));

    always_comb begin
      waiting_d[p] = waiting_q[p] + WAIT_W'(refuse_here) - WAIT_W'(reserve_old[p]) -
                     WAIT_W'(push_shared[p]);
      if (drop_hit[p]) begin
        waiting_d[p] = '0;
      end
    end

    always_comb begin
      length_d  = length_q[p] + COUNT_W'(push_reserve[p]) + COUNT_W'(push_shared[p]) -
                  COUNT_W'(pop[p]);
      granted_d = granted_count_q[p] + COUNT_W'(grant_taken[p]) - COUNT_W'(pop[p]);
      if (drop_hit[p]) begin
        length_d  = '0;
        granted_d = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[p]       <= '0;
        length_q[p]        <= '0;
        granted_count_q[p] <= '0;
        head_q[p]          <= '0;
        tail_q[p]          <= '0;
        ungranted_q[p]     <= 1'b0;
      end else begin
        waiting_q[p]       <= waiting_d[p];
        length_q[p]        <= length_d;
        granted_count_q[p] <= granted_d;
        ungranted_q[p]     <= (length_d != granted_d);
        if (push[p]) begin
          tail_q[p] <= push_last[p];
        end
        if (pop[p] && length_q[p] > COUNT_W'(1)) begin
          head_q[p] <= next_q[head_q[p]];
        end else if (push[p] && (length_q[p] == COUNT_W'(pop[p]))) begin
          head_q[p] <= push_first[p];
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
        if ((push_reserve[p] && (p == t)) || (push_shared[p] && (first_index == INDEX_W'(t)))) begin
          pushed      = 1'b1;
          pushed_port = PORT_SEL_W'(p);
        end
        if (push[p] && (length_q[p] != '0) && (tail_q[p] == INDEX_W'(t))) begin
          linked      = 1'b1;
          linked_next = push_first[p];
        end
        if (push_reserve[p] && push_shared[p] && (p == t)) begin
          linked      = 1'b1;
          linked_next = first_index;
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
    waiting_any_d = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      waiting_any_d |= (waiting_d[p] != '0);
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

endmodule
