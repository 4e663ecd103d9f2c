// Per-stream age matrix over the write trackers and the abort vector it yields.
module mkc_oe_age_matrix
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64
) (
  input  logic                       clk,

  // ALLOCATION
  input  logic                       alloc_valid,
  input  mkc_idx_t                   alloc_tag,
  input  mkc_stream_t                alloc_stream,

  // TRACKER STATE
  input  mkc_stream_t                wr_stream_q [NUM_WR_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input  logic [NUM_WR_TRACKERS-1:0] picked_q,
  input  logic [NUM_WR_TRACKERS-1:0] pick_onehot,     // picked this cycle
  input  logic [NUM_WR_TRACKERS-1:0] drop_onehot,     // dropped this cycle
  input  logic [NUM_WR_TRACKERS-1:0] dead_q,          // failed or aborted

  // ABORT
  input  logic                       abort_valid,
  input  mkc_idx_t                   abort_tag,
  output logic [NUM_WR_TRACKERS-1:0] abort_vec,

  output logic [NUM_WR_TRACKERS-1:0] older_pending   // an older live write is not yet picked
);

  localparam int unsigned N = NUM_WR_TRACKERS;

  // Row i holds the older writes of its stream that are neither picked nor dropped. The
  // column of a write clears in its pick cycle, so the next row test already counts it as
  // acknowledged and one stream can commit every cycle.
  logic [N-1:0] row_q [N];
  logic [N-1:0] row_d [N];
  logic [N-1:0] row_load;
  logic [N-1:0] column_clear;
  logic [N-1:0] same_stream;
  logic [N-1:0] new_row;
  logic [N-1:0] abort_column;

  // NEW ROW
  // Built from next-cycle state: a write retiring, picked or dropped in this cycle is left
  // out, or its bit would never clear.
  assign column_clear = pick_onehot | drop_onehot;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      same_stream[i] = (wr_stream_q[i] == alloc_stream);
    end
  end

  assign new_row = wr_live_q & ~picked_q & ~column_clear & same_stream;

  // ROWS
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      if (alloc_valid && (alloc_tag == IDX_W'(i))) begin
        row_d[i]    = new_row;
        row_load[i] = 1'b1;
      end else begin
        row_d[i]    = row_q[i] & ~column_clear;
        row_load[i] = |column_clear;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (row_load[i]) begin
        row_q[i] <= row_d[i];
      end
    end
  end

  // COMMIT WAIT
  // A dead write never commits, so it is masked here rather than left out of the row. The
  // row keeps it because a later failure of that write must still abort every younger write
  // of the stream through its column.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      older_pending[i] = |(row_q[i] & ~dead_q);
    end
  end

  // ABORT VECTOR
  // Every live, unpicked write whose row holds the failing write is younger in its stream.
  assign abort_column = abort_valid ? (N'(1) << abort_tag) : '0;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      abort_vec[i] = wr_live_q[i] & ~picked_q[i] & (|(row_q[i] & abort_column));
    end
  end

endmodule
