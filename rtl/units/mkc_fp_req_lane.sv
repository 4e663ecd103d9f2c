// One fabric request lane: resend or round-robin pick, then message formatting.
module mkc_fp_req_lane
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

  // RETRY QUEUE
  input  logic [NUM_TAGS-1:0] resend_vec,
  output logic [NUM_TAGS-1:0] resend_take_vec,  // one-hot, resend sent this cycle
  output mkc_idx_event_t      slice_write,      // request being formatted
  output mkc_slice_t          slice_write_slice,

  // FABRIC
  output logic                fab_valid_q,
  output mkc_fab_req_t        fab_req_q,
  input  logic                fab_credit
);

  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  logic [CREDIT_W-1:0] credit_count;
  logic                new_valid;
  logic [NUM_TAGS-1:0] new_grant;
  logic [INDEX_W-1:0]  new_index;
  logic                resend_valid;
  logic [NUM_TAGS-1:0] resend_grant;
  logic [INDEX_W-1:0]  resend_index;
  logic                pick_new;
  logic                pick_valid;
  logic [NUM_TAGS-1:0] pick_onehot;
  logic [INDEX_W-1:0]  pick_index;

  logic                pick_valid_s1;
  logic [NUM_TAGS-1:0] pick_onehot_s1;
  logic [INDEX_W-1:0]  pick_index_s1;
  logic                pick_resend_s1;
  mkc_line_addr_t      line_addr_s1;
  mkc_req_info_t       req_info_s1;
  mkc_slice_t          slice_s1;

  // PICK
  // No tag goes out twice because the trackers drop a request bit in the cycle after its pick.
  mkc_rr_arbiter #(
    .N (NUM_TAGS)
  ) u_resend_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (resend_vec),
    .take_i  (1'b1),
    .valid_o (resend_valid),
    .grant_o (resend_grant),
    .index_o (resend_index)
  );

  mkc_rr_arbiter #(
    .N (NUM_TAGS)
  ) u_new_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (req_vec),
    .take_i  (pick_new),
    .valid_o (new_valid),
    .grant_o (new_grant),
    .index_o (new_index)
  );

  assign pick_new   = ~resend_valid & new_valid & (credit_count != '0);
  assign pick_valid = resend_valid | pick_new;
  assign pick_onehot = resend_valid ? resend_grant : (new_grant & {NUM_TAGS{pick_new}});
  assign pick_index  = resend_valid ? resend_index : new_index;

  assign req_sent.valid  = pick_valid;
  assign req_sent.tag    = IDX_W'(pick_index);
  assign req_sent.resend = resend_valid;

  assign resend_take_vec = resend_grant & {NUM_TAGS{resend_valid}};

  // LANE CREDIT
  mkc_fp_tx_credit #(
    .TAKE_W (1)
  ) u_credit (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_up_q  (link_up_q),
    .fab_credit (fab_credit),
    .take       (pick_new),
    .count_q    (credit_count)
  );

  // PICK REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1 <= 1'b0;
    end else begin
      pick_valid_s1 <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      pick_onehot_s1 <= pick_onehot;
      pick_index_s1  <= pick_index;
      pick_resend_s1 <= resend_valid;
    end
  end

  // FORMAT
  always_comb begin
    line_addr_s1 = '0;
    req_info_s1  = '0;
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      if (pick_onehot_s1[i]) begin
        line_addr_s1 |= line_addr[i];
        req_info_s1  |= req_info[i];
      end
    end
  end

  assign slice_s1 = mkc_slice_hash(line_addr_s1, NUM_SLICES);

  assign slice_write.valid = pick_valid_s1;
  assign slice_write.tag   = IDX_W'(pick_index_s1);
  assign slice_write_slice = slice_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_valid_q <= 1'b0;
    end else begin
      fab_valid_q <= pick_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_s1) begin
      fab_req_q.opcode    <= req_info_s1.opcode;
      fab_req_q.relaxed   <= req_info_s1.relaxed;
      fab_req_q.reserved  <= pick_resend_s1;
      fab_req_q.slice     <= slice_s1;
      fab_req_q.tag       <= TAG_W'(TAG_BASE) + TAG_W'(pick_index_s1);
      fab_req_q.line_addr <= line_addr_s1;
    end
  end

endmodule
