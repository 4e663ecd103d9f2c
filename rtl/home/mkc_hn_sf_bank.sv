// One snoop filter bank: a one-port RAM column per way and the bank's update write queue.
module mkc_hn_sf_bank
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned SF_SETS    = 1024,
  parameter int unsigned SF_WAYS    = 8,
  localparam int unsigned SET_BITS  = $clog2(SF_SETS),
  localparam int unsigned BANK_SETS = SF_SETS / SF_BANKS,
  localparam int unsigned BANK_SET_W = (SET_BITS > SF_BANK_W) ? SET_BITS - SF_BANK_W : 1,
  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - SET_BITS,
  localparam int unsigned DATA_BITS = STORED_TAG_W + MAX_CPU_PORTS + 2,
  localparam int unsigned STORED_W  = DATA_BITS + SF_CHECK_W,
  localparam int unsigned LEVEL_W   = $clog2(SF_QUEUE_DEPTH + 1)
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // CLEAR AFTER RESET
  input  logic                  init_valid,
  input  logic [BANK_SET_W-1:0] init_set,

  // LOOKUP
  input  logic                  lookup_valid,
  input  logic [BANK_SET_W-1:0] lookup_set,
  output logic [STORED_W-1:0]   read_word [SF_WAYS],  // cycle after the lookup

  // WRITES
  input  logic                  update_valid,
  input  logic [BANK_SET_W-1:0] update_set,
  input  mkc_hn_way_t           update_way,
  input  mkc_hn_sf_entry_t      update_entry,
  input  logic                  correct_valid,
  input  logic [BANK_SET_W-1:0] correct_set,
  input  mkc_hn_way_t           correct_way,
  input  mkc_hn_sf_entry_t      correct_entry,
  output logic                  correct_taken,

  // LOOKUPS IN FLIGHT
  // Sets that were read and not yet merged. Their queued writes stay queued until the merge.
  input  logic [1:0]            flight_valid,
  input  logic [BANK_SET_W-1:0] flight_set [2],

  // FORWARDING
  input  logic [BANK_SET_W-1:0] forward_set,
  output logic [SF_WAYS-1:0]    forward_hit,
  output mkc_hn_sf_entry_t      forward_entry [SF_WAYS],

  // FILL
  output logic                  full_q,
  output logic                  room_next
);

  typedef struct packed {
    logic                      valid;
    logic                      exclusive;
    mkc_hn_presence_t          presence;
    logic [STORED_TAG_W-1:0]   tag;
  } stored_entry_t;

  logic [LEVEL_W-1:0]    level_q;
  logic                  head_valid;
  logic [BANK_SET_W-1:0] head_set;
  mkc_hn_way_t           head_way;
  mkc_hn_sf_entry_t      head_entry;
  logic                  head_blocked;
  logic                  pop;
  stored_entry_t         head_stored;
  logic [63:0]           head_padded;
  logic [SF_CHECK_W-1:0] head_check;
  logic [STORED_W-1:0]   write_word;
  logic [BANK_SET_W-1:0] address;

  // QUEUE
  mkc_hn_sf_queue #(
    .DEPTH   (SF_QUEUE_DEPTH),
    .SET_W   (BANK_SET_W),
    .SF_WAYS (SF_WAYS)
  ) u_queue (
    .clk           (clk),
    .rst_n         (rst_n),
    .update_valid  (update_valid),
    .update_set    (update_set),
    .update_way    (update_way),
    .update_entry  (update_entry),
    .correct_valid (correct_valid),
    .correct_set   (correct_set),
    .correct_way   (correct_way),
    .correct_entry (correct_entry),
    .correct_taken (correct_taken),
    .head_valid    (head_valid),
    .head_set      (head_set),
    .head_way      (head_way),
    .head_entry    (head_entry),
    .pop           (pop),
    .forward_set   (forward_set),
    .forward_hit   (forward_hit),
    .forward_entry (forward_entry),
    .level_q       (level_q),
    .room_next     (room_next)
  );

  assign full_q = (level_q == LEVEL_W'(SF_QUEUE_DEPTH));

  // PORT ARBITRATION
  // Clearing goes first, then the lookup, and the head is written in any other cycle.
  assign head_blocked = (flight_valid[0] && flight_set[0] == head_set)
                      || (flight_valid[1] && flight_set[1] == head_set);
  assign pop          = head_valid && !init_valid && !lookup_valid && !head_blocked;

  always_comb begin
    if (init_valid) begin
      address = init_set;
    end else if (lookup_valid) begin
      address = lookup_set;
    end else begin
      address = head_set;
    end
  end

  // ENCODE
  assign head_stored = '{
      valid: head_entry.valid,
      exclusive: head_entry.exclusive,
      presence: head_entry.presence,
      tag: head_entry.tag[STORED_TAG_W-1:0]
  };
  assign head_padded = 64'(head_stored);

  mkc_secded_enc u_encode (
    .data_i  (head_padded),
    .check_o (head_check)
  );

  // An all-zero word is an invalid entry with its correct check bits.
  assign write_word = init_valid ? '0 : {head_check, head_stored};

  // WAY COLUMNS
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    logic write_here;

    assign write_here = init_valid || (pop && head_way == mkc_hn_way_t'(w));

    mkc_ram_1rw #(
      .WIDTH (STORED_W),
      .DEPTH (BANK_SETS)
    ) u_column (
      .clk       (clk),
      .en_i      (lookup_valid || write_here),
      .wr_en_i   (!lookup_valid || init_valid),
      .addr_i    (address),
      .wr_data_i (write_word),
      .rd_data_o (read_word[w])
    );
  end

endmodule
