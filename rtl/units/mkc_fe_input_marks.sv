// Abort marks of the requests held in a two-entry input skid buffer.
module mkc_fe_input_marks
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  /* verilator lint_off UNUSEDSIGNAL */  // marks go by stream, the failing tag is not needed here
  input  mkc_abort_t  cu_all_abort,
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT BUFFER
  input  logic        in_handshake,
  input  mkc_stream_t in_stream,
  input  logic        out_take,
  output logic        out_marked,      // abort of this cycle included
  output mkc_stream_t held_stream [2]  // streams of the held requests, output first
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned COUNT_W = 2;

  typedef logic [COUNT_W-1:0] count_t;

  // Entries are kept output first, in step with the skid buffer.
  count_t      held_q;
  count_t      slot;
  logic        marked_q [ENTRIES];
  mkc_stream_t stream_q [ENTRIES];
  logic        marked_aged [ENTRIES];
  logic        marked_d [ENTRIES];
  mkc_stream_t stream_d [ENTRIES];
  logic        in_abort;

  assign slot     = held_q - count_t'(out_take);
  assign in_abort = cu_all_abort.valid & (cu_all_abort.stream == in_stream);

  always_comb begin
    for (int unsigned k = 0; k < ENTRIES; k++) begin
      marked_aged[k] = marked_q[k] | (cu_all_abort.valid & (stream_q[k] == cu_all_abort.stream));
    end
  end

  always_comb begin
    marked_d[0] = out_take ? marked_aged[1] : marked_aged[0];
    marked_d[1] = marked_aged[1];
    stream_d[0] = out_take ? stream_q[1] : stream_q[0];
    stream_d[1] = stream_q[1];

    if (in_handshake) begin
      marked_d[slot[0]] = in_abort;
      stream_d[slot[0]] = in_stream;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      for (int unsigned k = 0; k < ENTRIES; k++) begin
        marked_q[k] <= 1'b0;
        stream_q[k] <= '0;
      end
    end else begin
      if (in_handshake | out_take) begin
        held_q <= slot + count_t'(in_handshake);
      end
      for (int unsigned k = 0; k < ENTRIES; k++) begin
        marked_q[k] <= marked_d[k];
        stream_q[k] <= stream_d[k];
      end
    end
  end

  assign out_marked  = marked_aged[0];
  assign held_stream = stream_q;

endmodule
