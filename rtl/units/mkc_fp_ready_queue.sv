// Tags of one request lane in the order their lines became ready to request.
module mkc_fp_ready_queue #(
  parameter int unsigned NUM_TAGS = 64,
  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic [NUM_TAGS-1:0] ready_vec,   // request bits of the trackers
  output logic                out_valid,
  output logic [INDEX_W-1:0]  out_index,
  input  logic                out_take     // out_index is sent this cycle
);

  // Four lines can become ready in one cycle, so the queue is split into four banks of one
  // write port each, and consecutive places sit in consecutive banks.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROWS = (NUM_TAGS + SLOTS - 1) / SLOTS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned DEPTH = ROWS * SLOTS;  // one place per tag at least
  localparam int unsigned PLACE_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [INDEX_W-1:0]  bank_q [SLOTS][ROWS];
  logic [PLACE_W-1:0]  head_q;
  logic [PLACE_W-1:0]  tail_q;
  logic [COUNT_W-1:0]  count_q;
  logic [NUM_TAGS-1:0] queued_q;     // tag has an entry, fresh or stale

  logic [NUM_TAGS-1:0] fresh;
  logic [NUM_TAGS-1:0] fresh_reversed;
  logic                low_valid;
  logic [NUM_TAGS-1:0] low_onehot;
  logic [INDEX_W-1:0]  low_index;
  logic [NUM_TAGS-1:0] high_reversed;
  logic [INDEX_W-1:0]  high_reversed_index;
  logic [INDEX_W-1:0]  high_index;
  logic                second_low_valid;
  logic [NUM_TAGS-1:0] second_low_onehot;
  logic [INDEX_W-1:0]  second_low_index;
  logic [NUM_TAGS-1:0] second_high_reversed;
  logic [INDEX_W-1:0]  second_high_reversed_index;
  logic [INDEX_W-1:0]  second_high_index;
  logic                has_two;
  logic                has_three;
  logic                has_four;

  logic                head_valid;
  logic [INDEX_W-1:0]  head_index;
  logic                head_fresh;
  logic                pop;
  logic                bypass;
  logic [SLOTS-1:0]    slot_valid;
  logic [INDEX_W-1:0]  slot_index [SLOTS];
  logic [INDEX_W-1:0]  ranked_index [SLOTS];
  logic [2:0]          push_count;
  logic [BANK_W-1:0]   bank_rank [SLOTS];
  logic [SLOTS-1:0]    bank_write;
  logic [ROW_W-1:0]    bank_row [SLOTS];
  logic [INDEX_W-1:0]  bank_data [SLOTS];
  logic [NUM_TAGS-1:0] push_vec;
  logic [NUM_TAGS-1:0] pop_vec;

  function automatic logic [PLACE_W-1:0] advance(logic [PLACE_W-1:0] place, logic [2:0] step);
    logic [PLACE_W:0] sum;
    sum = {1'b0, place} + (PLACE_W + 1)'(step);
    if (sum >= (PLACE_W + 1)'(DEPTH)) begin
      sum = sum - (PLACE_W + 1)'(DEPTH);
    end
    return sum[PLACE_W-1:0];
  endfunction

  function automatic logic [NUM_TAGS-1:0] reverse(logic [NUM_TAGS-1:0] value);
    logic [NUM_TAGS-1:0] result;
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      result[i] = value[NUM_TAGS-1-i];
    end
    return result;
  endfunction

  // NEWLY READY
  // A W line and three unblocks (write retire, drop retire, read release) can make four lines
  // ready in one cycle. The lowest and highest two fresh tags are found in parallel, so four
  // enter together and any more wait a cycle.
  assign fresh          = ready_vec & ~queued_q;
  assign fresh_reversed = reverse(fresh);

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_low (
    .req_i    (fresh),
    .valid_o  (low_valid),
    .onehot_o (low_onehot),
    .index_o  (low_index)
  );

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_high (
    .req_i    (fresh_reversed),
    .valid_o  (),
    .onehot_o (high_reversed),
    .index_o  (high_reversed_index)
  );

  assign high_index = INDEX_W'(NUM_TAGS - 1) - high_reversed_index;

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_second_low (
    .req_i    (fresh & ~low_onehot),
    .valid_o  (second_low_valid),
    .onehot_o (second_low_onehot),
    .index_o  (second_low_index)
  );

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_second_high (
    .req_i    (fresh_reversed & ~high_reversed),
    .valid_o  (),
    .onehot_o (second_high_reversed),
    .index_o  (second_high_reversed_index)
  );

  assign second_high_index = INDEX_W'(NUM_TAGS - 1) - second_high_reversed_index;

  assign has_two   = second_low_valid;
  assign has_three = has_two & (second_low_index != high_index);
  assign has_four  = has_three & (second_high_index != second_low_index);

  // HEAD
  // An entry whose request has dropped (the line was aborted) is stale and is popped unsent.
  assign head_valid = (count_q != '0);
  assign head_index = bank_q[head_q[BANK_W-1:0]][ROW_W'(head_q >> BANK_W)];
  assign head_fresh = ready_vec[head_index];

  assign out_valid = head_valid ? head_fresh : low_valid;
  assign out_index = head_valid ? head_index : low_index;
  assign pop       = head_valid & (out_take | ~head_fresh);
  assign bypass    = ~head_valid & out_take;

  // PUSH
  // Slots in order: lowest, highest, second lowest, second highest. A bypassed lowest tag
  // leaves its slot empty and the others move up. The k-th tag pushed goes to the bank k
  // places after the tail.
  assign slot_valid    = {has_four, has_three, has_two, low_valid & ~bypass};
  assign slot_index[0] = low_index;
  assign slot_index[1] = high_index;
  assign slot_index[2] = second_low_index;
  assign slot_index[3] = second_high_index;

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      ranked_index[k] = slot_valid[0] ? slot_index[k] : slot_index[(k+1)%SLOTS];
    end
    push_count = 3'(slot_valid[0]) + 3'(slot_valid[1]) + 3'(slot_valid[2]) + 3'(slot_valid[3]);
  end

  always_comb begin
    for (int unsigned b = 0; b < SLOTS; b++) begin
      logic [PLACE_W-1:0] place;
      bank_rank[b]  = BANK_W'(b) - tail_q[BANK_W-1:0];
      place         = advance(tail_q, 3'(bank_rank[b]));
      bank_write[b] = (3'(bank_rank[b]) < push_count);
      bank_row[b]   = ROW_W'(place >> BANK_W);
      bank_data[b]  = ranked_index[bank_rank[b]];
    end
  end

  always_comb begin
    push_vec = '0;
    if (slot_valid[0]) begin
      push_vec |= low_onehot;
    end
    if (slot_valid[1]) begin
      push_vec |= reverse(high_reversed);
    end
    if (slot_valid[2]) begin
      push_vec |= second_low_onehot;
    end
    if (slot_valid[3]) begin
      push_vec |= reverse(second_high_reversed);
    end
  end

  always_comb begin
    pop_vec = '0;
    if (pop) begin
      pop_vec = NUM_TAGS'(1) << head_index;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      queued_q <= '0;
    end else if (pop || (push_count != '0)) begin
      head_q   <= pop ? advance(head_q, 3'd1) : head_q;
      tail_q   <= advance(tail_q, push_count);
      count_q  <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
      queued_q <= (queued_q & ~pop_vec) | push_vec;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < SLOTS; b++) begin
      if (bank_write[b]) begin
        bank_q[b][bank_row[b]] <= bank_data[b];
      end
    end
  end

endmodule
