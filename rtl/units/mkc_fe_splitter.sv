// Cuts the burst at the head of its queue into line ops, one per cycle.
module mkc_fe_splitter
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_fe_pkg::*;
#(
  parameter int unsigned DATA_WIDTH = 512
) (
  input  logic          clk,
  input  logic          rst_n,

  // BURST QUEUE HEAD
  input  logic          head_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // the first-row count only matters for a two-row line
  input  mkc_fe_burst_t head,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic          head_pop,    // the last op of the head burst is taken this cycle

  // OP REGISTER
  output logic          op_valid_q,
  output mkc_fe_op_t    op_q,
  input  logic          op_take
);

  localparam int unsigned ROW_BYTES = DATA_WIDTH / 8;
  localparam int unsigned LANE_W = $clog2(ROW_BYTES);

  logic                    later_q;    // the head burst has given its first op
  mkc_line_addr_t          line_q;
  logic [BURST_BEAT_W-1:0] remain_q;

  logic                    advance;
  logic                    first;
  mkc_line_addr_t          line;
  mkc_line_addr_t          line_step;
  mkc_line_addr_t          line_next;
  logic [BURST_BEAT_W-1:0] remain;
  logic [BEAT_CNT_W-1:0]   limit;
  logic                    last;
  logic [BEAT_CNT_W-1:0]   beats;
  /* verilator lint_off UNUSEDSIGNAL */  // the start offset only sets the row plan of a two-row line
  logic [OFFSET_W-1:0]     offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    first_row;
  logic [BEAT_CNT_W-1:0]   beats_first;
  logic [BEAT_CNT_W-1:0]   beats_second;
  mkc_fe_op_t              op_d;

  // NEXT OP
  assign advance = head_valid & (~op_valid_q | op_take);
  assign first   = ~later_q;
  assign line    = first ? head.line : line_q;
  assign remain  = first ? head.beats : remain_q;
  assign offset  = first ? head.offset : head.later_offset;
  assign limit   = first ? head.first_beats : BEAT_CNT_W'(LINE_BYTES >> head.size);
  assign last    = head.fixed | (remain <= BURST_BEAT_W'(limit));
  assign beats   = last ? BEAT_CNT_W'(remain) : limit;

  assign head_pop = advance & last;

  // Inside a wrap region only the low line bits count, so the op after the
  // region end goes back to the region base.
  assign line_step = head.wrap ? mkc_line_addr_t'(head.line_wrap) : '1;
  assign line_next = (line & ~line_step) | ((line + 1'b1) & line_step);

  // ROW PLAN
  // Both candidate op lengths are compared with the row limit in parallel
  // with the last-op test, so no compare waits on another.
  if (ROW_BYTES >= LINE_BYTES) begin : g_one_row
    assign first_row    = 1'b0;
    assign beats_first  = beats;
    assign beats_second = '0;
  end else begin : g_two_rows
    logic [BEAT_CNT_W-1:0] row_limit;
    logic                  remain_cross;
    logic                  limit_cross;
    logic                  row_cross;
    logic [BEAT_CNT_W-1:0] remain_second;
    logic [BEAT_CNT_W-1:0] limit_second;

    assign row_limit     = first ? head.first_row_beats : BEAT_CNT_W'(ROW_BYTES >> head.size);
    assign first_row     = offset[LANE_W];
    assign remain_cross  = remain > BURST_BEAT_W'(row_limit);
    assign limit_cross   = limit > row_limit;
    assign remain_second = BEAT_CNT_W'(remain) - row_limit;
    assign limit_second  = limit - row_limit;
    assign row_cross     = ~first_row & ~head.fixed & (last ? remain_cross : limit_cross);
    assign beats_first   = row_cross ? row_limit : beats;
    assign beats_second  = ~row_cross ? '0 : last ? remain_second : limit_second;
  end

  always_comb begin
    op_d              = '0;
    op_d.line         = line;
    op_d.beats        = beats;
    op_d.first_row    = first_row;
    op_d.beats_first  = beats_first;
    op_d.beats_second = beats_second;
    op_d.last         = last;
    op_d.burst        = head.burst;
    op_d.stream       = head.stream;
    op_d.relaxed      = head.relaxed;
    op_d.nosnoop      = head.nosnoop;
    op_d.err          = head.err;
  end

  // PROGRESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      later_q    <= 1'b0;
      op_valid_q <= 1'b0;
    end else begin
      if (advance) begin
        later_q <= ~last;
      end
      if (advance | op_take) begin
        op_valid_q <= advance;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance & ~last) begin
      line_q   <= line_next;
      remain_q <= remain - BURST_BEAT_W'(limit);
    end
    if (advance) begin
      op_q <= op_d;
    end
  end

endmodule
