// Write data channel: tag pick, write buffer reads and flit output.
module mkc_fp_tx_data
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       link_up_q,

  // WRITE TRACKER
  input  logic [NUM_WR_TRACKERS-1:0] wt_fp_data_vec,
  output mkc_data_sent_t             fp_wt_data_sent,
  input  mkc_slice_t                 issue_slice_s1,   // slice of the write being read

  // WRITE BUFFER
  output logic                       fp_fe_wbuf_rd_valid,
  output mkc_idx_t                   fp_fe_wbuf_rd_tag,
  output logic                       fp_fe_wbuf_rd_beat,
  input  logic [DATA_WIDTH-1:0]      fe_fp_wbuf_data_q,
  input  logic [STRB_W-1:0]          fe_fp_wbuf_mask_q,
  input  logic [POISON_W-1:0]        fe_fp_wbuf_poison_q,
  input  logic [POISON_W-1:0]        fe_fp_wbuf_ded_q,

  // FABRIC
  output logic                       fab_txdat_valid,
  output mkc_fab_wdat_t              fab_txdat,
  output logic [DATA_WIDTH-1:0]      fab_txdat_data,
  output logic [STRB_W-1:0]          fab_txdat_mask,
  output logic [POISON_W-1:0]        fab_txdat_poison,
  input  logic                       fab_txdat_credit
);

  localparam int unsigned BEATS_PER_LINE = LINE_BITS / DATA_WIDTH;
  localparam int unsigned INDEX_W = $clog2(NUM_WR_TRACKERS);
  localparam logic LAST_BEAT = 1'(BEATS_PER_LINE - 1);
  localparam logic TWO_ROWS = (BEATS_PER_LINE > 1);

  logic [CREDIT_W-1:0]        credit_count;
  logic                       credit_ok;
  logic [NUM_WR_TRACKERS-1:0] busy_q;          // picked, last flit not yet out
  logic [NUM_WR_TRACKERS-1:0] eligible;
  logic                       arb_valid;
  logic [NUM_WR_TRACKERS-1:0] arb_grant;
  logic [INDEX_W-1:0]         arb_index;
  logic                       second_due_q;    // first row read, second row waits
  logic                       second_take;
  logic                       pick;

  logic                       issue_valid_s1;
  logic [INDEX_W-1:0]         issue_index_s1;
  logic                       issue_beat_s1;
  logic                       issue_last_s1;

  logic                       pipe_valid_q [WBUF_RD_LAT];
  mkc_fab_wdat_t              pipe_header_q [WBUF_RD_LAT];
  logic                       return_valid;
  mkc_fab_wdat_t              return_header;
  logic                       return_ded;
  logic                       line_ded_q;    // ded seen on earlier rows of the line

  // PICK
  // Every row read takes one credit the cycle before it. At 256 bits the second row of a
  // picked line waits for its own credit, and no other line is picked until it has gone.
  assign eligible    = wt_fp_data_vec & ~busy_q;
  assign credit_ok   = (credit_count != '0);
  assign second_take = second_due_q & credit_ok;
  assign pick        = arb_valid & credit_ok & ~second_due_q;

  mkc_rr_arbiter #(
    .N(NUM_WR_TRACKERS)
  ) u_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (eligible),
    .take_i  (pick),
    .valid_o (arb_valid),
    .grant_o (arb_grant),
    .index_o (arb_index)
  );

  mkc_fp_tx_credit #(
    .TAKE_W(1)
  ) u_credit (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_up_q  (link_up_q),
    .fab_credit (fab_txdat_credit),
    .take       (pick | second_take),
    .count_q    (credit_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (pick || fp_wt_data_sent.valid) begin
      for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
        if (pick && arb_grant[i]) begin
          busy_q[i] <= 1'b1;
        end else if (fp_wt_data_sent.valid && (fp_wt_data_sent.tag == IDX_W'(i))) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // BUFFER READ ISSUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      issue_beat_s1  <= 1'b0;
      second_due_q   <= 1'b0;
    end else begin
      if (pick || second_take || issue_valid_s1) begin
        issue_valid_s1 <= pick | second_take;
        issue_beat_s1  <= second_take;
      end
      if (pick || second_take) begin
        second_due_q <= pick & TWO_ROWS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      issue_index_s1 <= arb_index;
    end
  end

  assign issue_last_s1 = (issue_beat_s1 == LAST_BEAT);

  assign fp_fe_wbuf_rd_valid = issue_valid_s1;
  assign fp_fe_wbuf_rd_tag   = IDX_W'(issue_index_s1);
  assign fp_fe_wbuf_rd_beat  = issue_beat_s1;

  // READ LATENCY PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < WBUF_RD_LAT; k++) begin
        pipe_valid_q[k] <= 1'b0;
      end
    end else begin
      pipe_valid_q[0] <= issue_valid_s1;
      for (int unsigned k = 1; k < WBUF_RD_LAT; k++) begin
        pipe_valid_q[k] <= pipe_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s1) begin
      pipe_header_q[0].slice <= issue_slice_s1;
      pipe_header_q[0].tag   <= TAG_W'(issue_index_s1);
      pipe_header_q[0].beat  <= issue_beat_s1;
      pipe_header_q[0].last  <= issue_last_s1;
    end
    for (int unsigned k = 1; k < WBUF_RD_LAT; k++) begin
      if (pipe_valid_q[k-1]) begin
        pipe_header_q[k] <= pipe_header_q[k-1];
      end
    end
  end

  assign return_valid  = pipe_valid_q[WBUF_RD_LAT-1];
  assign return_header = pipe_header_q[WBUF_RD_LAT-1];
  assign return_ded    = line_ded_q | (|fe_fp_wbuf_ded_q);

  // FLIT OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_txdat_valid <= 1'b0;
      fp_wt_data_sent <= '0;
      line_ded_q      <= 1'b0;
    end else begin
      fab_txdat_valid       <= return_valid;
      fp_wt_data_sent.valid <= return_valid & return_header.last;
      if (return_valid) begin
        fp_wt_data_sent.tag <= IDX_W'(return_header.tag);
        fp_wt_data_sent.ded <= return_ded;
        line_ded_q          <= return_ded & ~return_header.last;
      end
    end
  end

  // A chunk that failed its check goes out poisoned.
  always_ff @(posedge clk) begin
    if (return_valid) begin
      fab_txdat        <= return_header;
      fab_txdat_data   <= fe_fp_wbuf_data_q;
      fab_txdat_mask   <= fe_fp_wbuf_mask_q;
      fab_txdat_poison <= fe_fp_wbuf_poison_q | fe_fp_wbuf_ded_q;
    end
  end

endmodule
