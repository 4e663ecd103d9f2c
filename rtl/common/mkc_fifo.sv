// Synchronous FIFO in flops with valid-ready on both sides.
module mkc_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [WIDTH-1:0]   in_data,
  output logic               out_valid,
  input  logic               out_ready,
  output logic [WIDTH-1:0]   out_data,
  output logic [LEVEL_W-1:0] level
);

  logic [WIDTH-1:0]   storage_q [DEPTH];
  logic [PTR_W-1:0]   write_ptr_q;
  logic [PTR_W-1:0]   read_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  assign in_ready  = (level_q != LEVEL_W'(DEPTH));
  assign out_valid = (level_q != '0);
  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;
  assign out_data  = storage_q[read_ptr_q];
  assign level     = level_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data;
    end
  end

endmodule
