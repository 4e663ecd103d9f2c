// Stream and abort mark of every burst that is accepted and not yet fully split.
module mkc_fe_marks
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_BURSTS  = 64,
  parameter int unsigned NUM_STREAMS = 32
) (
  input  logic                   clk,
  input  logic                   rst_n,
  /* verilator lint_off UNUSEDSIGNAL */  // marks go by stream, the failing tag is not needed here
  input  mkc_abort_t             cu_all_abort,
  /* verilator lint_on UNUSEDSIGNAL */

  // ACCEPT AND SPLIT
  input  logic                   alloc_valid,
  input  mkc_idx_t               alloc_burst,
  input  mkc_stream_t            alloc_stream,
  input  logic                   alloc_err,
  input  logic                   done_valid,     // last op of the burst taken
  input  mkc_idx_t               done_burst,

  // OP UNDER ISSUE
  /* verilator lint_off UNUSEDSIGNAL */  // upper index bits are zero below 128 bursts
  input  mkc_idx_t               query_burst,
  /* verilator lint_on UNUSEDSIGNAL */
  input  mkc_stream_t            query_stream,
  output logic                   query_marked,

  output logic [NUM_STREAMS-1:0] stream_live
);

  localparam int unsigned BURST_W = (NUM_BURSTS > 1) ? $clog2(NUM_BURSTS) : 1;

  logic [NUM_BURSTS-1:0] live_q;
  logic [NUM_BURSTS-1:0] marked_q;
  mkc_stream_t           stream_q [NUM_BURSTS];
  logic                  alloc_abort;

  assign alloc_abort = cu_all_abort.valid & (cu_all_abort.stream == alloc_stream);

  // PER BURST
  for (genvar b = 0; b < NUM_BURSTS; b++) begin : g_burst
    logic alloc_hit;
    logic done_hit;
    logic abort_hit;

    assign alloc_hit = alloc_valid & (alloc_burst == IDX_W'(b));
    assign done_hit  = done_valid & (done_burst == IDX_W'(b));
    assign abort_hit = cu_all_abort.valid & live_q[b] & (stream_q[b] == cu_all_abort.stream);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[b]   <= 1'b0;
        marked_q[b] <= 1'b0;
      end else begin
        if (alloc_hit | done_hit) begin
          live_q[b] <= alloc_hit;
        end
        if (alloc_hit | abort_hit) begin
          marked_q[b] <= ~alloc_hit | alloc_err | alloc_abort;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        stream_q[b] <= alloc_stream;
      end
    end
  end

  // The abort of this very cycle counts, so the op issued with it takes no tag.
  assign query_marked = marked_q[query_burst[BURST_W-1:0]]
                      | (cu_all_abort.valid & (cu_all_abort.stream == query_stream));

  // LIVE BURSTS PER STREAM
  always_comb begin
    stream_live = '0;
    for (int unsigned b = 0; b < NUM_BURSTS; b++) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (live_q[b] && (stream_q[b] == STREAM_W'(s))) begin
          stream_live[s] = 1'b1;
        end
      end
    end
  end

endmodule
