// Update writes waiting for one snoop filter bank, and their forwarding into a lookup.
module mkc_hn_sf_queue
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DEPTH   = SF_QUEUE_DEPTH,
  parameter int unsigned SET_W   = 8,      // set index inside the bank
  parameter int unsigned SF_WAYS = 8,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,

  // PUSH
  // A correction is older than the update of the same cycle, so the update wins the merge.
  input  logic               update_valid,
  input  logic [SET_W-1:0]   update_set,
  input  mkc_hn_way_t        update_way,
  input  mkc_hn_sf_entry_t   update_entry,
  input  logic               correct_valid,
  input  logic [SET_W-1:0]   correct_set,
  input  mkc_hn_way_t        correct_way,
  input  mkc_hn_sf_entry_t   correct_entry,
  output logic               correct_taken,

  // HEAD
  output logic               head_valid,
  output logic [SET_W-1:0]   head_set,
  output mkc_hn_way_t        head_way,
  output mkc_hn_sf_entry_t   head_entry,
  input  logic               pop,

  // FORWARDING
  input  logic [SET_W-1:0]   forward_set,
  output logic [SF_WAYS-1:0] forward_hit,
  output mkc_hn_sf_entry_t   forward_entry [SF_WAYS],

  // FILL
  output logic [LEVEL_W-1:0] level_q,
  output logic               room_next     // a slot is free after this cycle
);

  typedef struct packed {
    logic [SET_W-1:0] set;
    mkc_hn_way_t      way;
    mkc_hn_sf_entry_t entry;
  } queue_entry_t;

  // Slot 0 is the oldest write, and a pop shifts every slot down by one.
  queue_entry_t       slot_q [DEPTH];
  queue_entry_t       slot_d [DEPTH];
  logic [LEVEL_W-1:0] level_d;
  logic [LEVEL_W-1:0] kept;
  logic               pop_taken;
  logic               update_taken;

  assign head_valid = (level_q != '0);
  assign head_set   = slot_q[0].set;
  assign head_way   = slot_q[0].way;
  assign head_entry = slot_q[0].entry;

  assign pop_taken     = pop & head_valid;
  assign update_taken  = update_valid;
  assign kept          = level_q - LEVEL_W'(pop_taken);
  assign correct_taken = correct_valid & (kept + LEVEL_W'(update_taken) < LEVEL_W'(DEPTH));
  assign level_d       = kept + LEVEL_W'(update_taken) + LEVEL_W'(correct_taken);
  assign room_next     = (level_d < LEVEL_W'(DEPTH));

  // SLOTS
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop_taken && i + 1 < DEPTH) begin
        slot_d[i] = slot_q[i+1];
      end else begin
        slot_d[i] = slot_q[i];
      end
      if (correct_taken && LEVEL_W'(i) == kept) begin
        slot_d[i] = '{set: correct_set, way: correct_way, entry: correct_entry};
      end
      if (update_taken && LEVEL_W'(i) == kept + LEVEL_W'(correct_taken)) begin
        slot_d[i] = '{set: update_set, way: update_way, entry: update_entry};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (pop_taken || update_taken || correct_taken) begin
      level_q <= level_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop_taken || update_taken || correct_taken) begin
        slot_q[i] <= slot_d[i];
      end
    end
  end

  // FORWARDING
  // The youngest write to a way of the set wins.
  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      forward_hit[w]   = 1'b0;
      forward_entry[w] = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (LEVEL_W'(i) < level_q && slot_q[i].set == forward_set
            && slot_q[i].way == mkc_hn_way_t'(w)) begin
          forward_hit[w]   = 1'b1;
          forward_entry[w] = slot_q[i].entry;
        end
      end
    end
  end

endmodule
