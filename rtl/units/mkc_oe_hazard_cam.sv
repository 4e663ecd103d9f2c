// Same-line hazard CAM over every write and read tracker.
module mkc_oe_hazard_cam
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // ALLOCATION
  input  logic                       wr_alloc_valid,
  input  mkc_idx_t                   wr_alloc_tag,
  input  mkc_line_addr_t             wr_alloc_line,
  input  logic                       rd_alloc_valid,
  input  mkc_idx_t                   rd_alloc_tag,
  input  mkc_line_addr_t             rd_alloc_line,

  // TRACKER STATE
  input  mkc_line_addr_t             wr_line_addr_q [NUM_WR_TRACKERS],
  input  mkc_line_addr_t             rd_line_addr_q [NUM_RD_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input  logic [NUM_RD_TRACKERS-1:0] rd_live_q,

  // LEAVING ENTRIES
  input  mkc_idx_event_t             wr_retire,      // acknowledge, commit or abort
  input  mkc_idx_event_t             wr_drop,
  input  mkc_idx_event_t             rd_release,
  input  logic [NUM_WR_TRACKERS-1:0] wr_leave,
  input  logic [NUM_RD_TRACKERS-1:0] rd_leave,

  output logic [NUM_WR_TRACKERS-1:0] wr_blocked_q,
  output logic [NUM_RD_TRACKERS-1:0] rd_blocked_q
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;

  typedef struct packed {
    logic     is_read;
    mkc_idx_t index;
  } mkc_oe_pred_t;

  logic [NW-1:0] wr_tail_q;
  logic [NR-1:0] rd_tail_q;
  mkc_oe_pred_t  wr_pred_q [NW];
  mkc_oe_pred_t  rd_pred_q [NR];

  // Hits on the current tails, for the new write (by_wr) and the new read (by_rd).
  logic [NW-1:0] wr_tail_by_wr;
  logic [NR-1:0] rd_tail_by_wr;
  logic [NW-1:0] wr_tail_by_rd;
  logic [NR-1:0] rd_tail_by_rd;
  logic          same_line;
  mkc_oe_pred_t  wr_new_pred;
  mkc_oe_pred_t  rd_new_pred;
  logic          wr_new_blocked;
  logic          rd_new_blocked;
  logic [NW-1:0] wr_unblock;
  logic [NR-1:0] rd_unblock;

  function automatic mkc_oe_pred_t encode_hit(logic [NW-1:0] wr_hit, logic [NR-1:0] rd_hit);
    mkc_oe_pred_t pred;
    pred.is_read = |rd_hit;
    pred.index   = '0;
    for (int unsigned i = 0; i < NW; i++) begin
      if (wr_hit[i]) begin
        pred.index |= IDX_W'(i);
      end
    end
    for (int unsigned i = 0; i < NR; i++) begin
      if (rd_hit[i]) begin
        pred.index |= IDX_W'(i);
      end
    end
    return pred;
  endfunction

  function automatic logic leaves(mkc_oe_pred_t pred, mkc_idx_event_t retire, mkc_idx_event_t drop,
                                  mkc_idx_event_t read_release);
    if (pred.is_read) begin
      return read_release.valid & (read_release.tag == pred.index);
    end
    return (retire.valid & (retire.tag == pred.index)) | (drop.valid & (drop.tag == pred.index));
  endfunction

  // LOOKUP
  // Only a tail that stays this cycle can match, so each line has one tail and a new op
  // gets exactly one predecessor.
  always_comb begin
    for (int unsigned i = 0; i < NW; i++) begin
      wr_tail_by_wr[i] = wr_alloc_valid & wr_live_q[i] & wr_tail_q[i] & ~wr_leave[i]
                       & (wr_line_addr_q[i] == wr_alloc_line);
      wr_tail_by_rd[i] = rd_alloc_valid & wr_live_q[i] & wr_tail_q[i] & ~wr_leave[i]
                       & (wr_line_addr_q[i] == rd_alloc_line);
    end
    for (int unsigned i = 0; i < NR; i++) begin
      rd_tail_by_wr[i] = wr_alloc_valid & rd_live_q[i] & rd_tail_q[i] & ~rd_leave[i]
                       & (rd_line_addr_q[i] == wr_alloc_line);
      rd_tail_by_rd[i] = rd_alloc_valid & rd_live_q[i] & rd_tail_q[i] & ~rd_leave[i]
                       & (rd_line_addr_q[i] == rd_alloc_line);
    end
  end

  // A write and a read on one line in the same cycle chain write first.
  assign same_line = wr_alloc_valid & rd_alloc_valid & (wr_alloc_line == rd_alloc_line);

  assign wr_new_pred    = encode_hit(wr_tail_by_wr, rd_tail_by_wr);
  assign wr_new_blocked = (|wr_tail_by_wr) | (|rd_tail_by_wr);

  always_comb begin
    if (same_line) begin
      rd_new_pred.is_read = 1'b0;
      rd_new_pred.index   = wr_alloc_tag;
      rd_new_blocked      = 1'b1;
    end else begin
      rd_new_pred    = encode_hit(wr_tail_by_rd, rd_tail_by_rd);
      rd_new_blocked = (|wr_tail_by_rd) | (|rd_tail_by_rd);
    end
  end

  // RELEASE
  always_comb begin
    for (int unsigned i = 0; i < NW; i++) begin
      wr_unblock[i] = wr_blocked_q[i] & leaves(wr_pred_q[i], wr_retire, wr_drop, rd_release);
    end
    for (int unsigned i = 0; i < NR; i++) begin
      rd_unblock[i] = rd_blocked_q[i] & leaves(rd_pred_q[i], wr_retire, wr_drop, rd_release);
    end
  end

  // WRITE ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tail_q    <= '0;
      wr_blocked_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NW; i++) begin
        if (wr_alloc_valid && (wr_alloc_tag == IDX_W'(i))) begin
          wr_tail_q[i]    <= ~same_line;
          wr_blocked_q[i] <= wr_new_blocked;
        end else begin
          if (wr_tail_by_wr[i] | wr_tail_by_rd[i]) begin
            wr_tail_q[i] <= 1'b0;
          end
          if (wr_unblock[i]) begin
            wr_blocked_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NW; i++) begin
      if (wr_alloc_valid && (wr_alloc_tag == IDX_W'(i))) begin
        wr_pred_q[i] <= wr_new_pred;
      end
    end
  end

  // READ ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_tail_q    <= '0;
      rd_blocked_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NR; i++) begin
        if (rd_alloc_valid && (rd_alloc_tag == IDX_W'(i))) begin
          rd_tail_q[i]    <= 1'b1;
          rd_blocked_q[i] <= rd_new_blocked;
        end else begin
          if (rd_tail_by_wr[i] | rd_tail_by_rd[i]) begin
            rd_tail_q[i] <= 1'b0;
          end
          if (rd_unblock[i]) begin
            rd_blocked_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NR; i++) begin
      if (rd_alloc_valid && (rd_alloc_tag == IDX_W'(i))) begin
        rd_pred_q[i] <= rd_new_pred;
      end
    end
  end

endmodule
