// One fabric request lane: resend or oldest ready request, formatted in the pick cycle.
module mkc_fp_req_lane
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_TAGS   = 64,
  parameter int unsigned TAG_BASE   = 0,   // fabric tag of index 0
  parameter int unsigned NUM_SLICES = 8
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                link_up_q,

  // TRACKERS
  input  logic [NUM_TAGS-1:0] req_vec,
  input  mkc_req_info_t       req_info [NUM_TAGS],
  input  mkc_line_addr_t      line_addr [NUM_TAGS],
  output mkc_tag_event_t      req_sent,

  // RETRY LISTS
  input  logic [NUM_TAGS-1:0] resend_vec,        // resends waiting from earlier cycles
  input  mkc_idx_event_t      pop_now,           // matched by a credit grant this cycle
  input  mkc_slice_t          pop_slice,
  output logic [NUM_TAGS-1:0] resend_take_vec,   // one-hot, waiting resend sent this cycle
  input  mkc_idx_event_t      link_write,        // list link of a tag of this lane
  input  mkc_tag_t            link_write_data,
  output mkc_tag_t            link_q [NUM_TAGS],

  // FABRIC
  output logic                fab_valid_q,
  output mkc_fab_req_t        fab_req_q,
  input  logic                fab_credit
);

  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  logic [CREDIT_W-1:0] credit_count;
  logic                queued_valid;
  logic                queued_resend;
  logic [INDEX_W-1:0]  queued_index;
  logic [NUM_TAGS-1:0] queued_onehot;
  logic                pick_popped;
  logic                pick_waiting;
  logic                pick_new;
  logic                pick_valid;
  logic [INDEX_W-1:0]  pick_index;
  mkc_line_addr_t      pick_line_addr;
  mkc_req_info_t       pick_info;
  mkc_slice_t          pick_slice;

  // PICK
  // A resend matched in this cycle goes first, then waiting resends, then new requests. No
  // tag goes out twice because the trackers drop a request bit in the cycle after its pick.
  // The waiting resends are taken lowest tag first. That keeps the resend bound, because no
  // new request can be sent and then refused while one waits, so every other tag of the lane
  // goes ahead of it at most once.
  mkc_fp_ready_queue #(
    .NUM_TAGS (NUM_TAGS),
    .LINK_W   (TAG_W)
  ) u_ready_queue (
    .clk              (clk),
    .rst_n            (rst_n),
    .ready_vec        (req_vec),
    .resend_vec       (resend_vec),
    .out_valid        (queued_valid),
    .out_resend       (queued_resend),
    .out_index        (queued_index),
    .out_onehot       (queued_onehot),
    .out_take         (pick_new),
    .link_write       (link_write.valid),
    .link_write_index (INDEX_W'(link_write.tag)),
    .link_write_data  (link_write_data),
    .link_q           (link_q)
  );

  assign pick_popped  = pop_now.valid;
  assign pick_waiting = ~pop_now.valid & queued_valid & queued_resend;
  assign pick_new     = ~pop_now.valid & queued_valid & ~queued_resend & (credit_count != '0);
  assign pick_valid   = pick_popped | pick_waiting | pick_new;
  assign pick_index   = pop_now.valid ? INDEX_W'(pop_now.tag) : queued_index;

  assign req_sent.valid  = pick_valid;
  assign req_sent.tag    = IDX_W'(pick_index);
  assign req_sent.resend = pick_popped | pick_waiting;

  assign resend_take_vec = queued_onehot & {NUM_TAGS{pick_waiting}};

  // LANE CREDIT
  mkc_fp_tx_credit #(
    .TAKE_W(1)
  ) u_credit (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_up_q  (link_up_q),
    .fab_credit (fab_credit),
    .take       (pick_new),
    .count_q    (credit_count)
  );

  // FORMAT
  // A popped resend takes the slice of the grant that matched it, which keeps the hash off
  // the path from the port.
  always_comb begin
    pick_line_addr = '0;
    pick_info      = '0;
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      if (pick_index == INDEX_W'(i)) begin
        pick_line_addr |= line_addr[i];
        pick_info |= req_info[i];
      end
    end
  end

  assign pick_slice = pick_popped ? pop_slice : mkc_slice_hash(pick_line_addr, NUM_SLICES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_valid_q <= 1'b0;
    end else begin
      fab_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      fab_req_q.opcode    <= pick_info.opcode;
      fab_req_q.relaxed   <= pick_info.relaxed;
      fab_req_q.reserved  <= pick_popped | pick_waiting;
      fab_req_q.slice     <= pick_slice;
      fab_req_q.tag       <= TAG_W'(TAG_BASE) + TAG_W'(pick_index);
      fab_req_q.line_addr <= pick_line_addr;
    end
  end

endmodule
