// Receive queue of one ingress channel: a head register with a RAM ring behind it.
module mkc_hn_ingress_queue #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 8,  // head register included
  parameter int unsigned MARK_W = 1,
  localparam int unsigned RING = (DEPTH > 1) ? DEPTH - 1 : 1,
  localparam int unsigned PTR_W = (RING > 1) ? $clog2(RING) : 1,
  localparam int unsigned LEVEL_W = $clog2(RING + 1),
  localparam int unsigned MARK_PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned MARK_LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              flush,         // drop every entry, the input included
  input  logic              in_valid,
  input  logic [WIDTH-1:0]  in_data,
  input  logic              take,          // the head leaves this cycle
  output logic              head_valid_q,
  output logic [WIDTH-1:0]  head_q,
  output logic              head_load,     // the head register loads next_data this cycle
  output logic [WIDTH-1:0]  next_data,
  output logic              overflow,      // a message arrived with every entry full

  // VERDICTS
  input  logic              mark_valid,    // verdict of the oldest entry that has none
  input  logic [MARK_W-1:0] mark,
  output logic              head_marked,   // the head has its verdict this cycle
  output logic [MARK_W-1:0] head_mark
);

  logic [PTR_W-1:0]   read_ptr_q;
  logic [PTR_W-1:0]   read_ptr_d;
  logic [PTR_W-1:0]   write_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               ring_empty;
  logic               ring_full;
  logic               head_free;
  logic               push;
  logic               pop;
  logic [WIDTH-1:0]   ring_read;
  logic               fresh;
  logic               fresh_q;        // the oldest ring entry was written last cycle
  logic [WIDTH-1:0]   fresh_data_q;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RING - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The ring is bypassed when it is empty, so a message reaches the head register in the
  // cycle it is at the port.
  assign ring_empty = (level_q == '0);
  assign ring_full  = (level_q == LEVEL_W'(RING));
  assign head_free  = ~head_valid_q | take;
  assign head_load  = ~flush & head_free & (~ring_empty | in_valid);
  assign next_data  = ring_empty ? in_data : (fresh_q ? fresh_data_q : ring_read);
  assign pop        = head_load & ~ring_empty;
  assign push       = ~flush & in_valid & ~(head_load & ring_empty);
  assign overflow   = push & ring_full & ~pop;

  // HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (flush || head_free) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= next_data;
    end
  end

  // RING
  assign read_ptr_d = pop ? advance(read_ptr_q) : read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else if (flush) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= advance(write_ptr_q);
      end
      read_ptr_q <= read_ptr_d;
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  // The RAM is read every cycle at the oldest entry of the next cycle, so that entry is at its
  // output when the head frees. A row is never read in the cycle it is written, so an entry
  // that is oldest in the cycle after its write comes from a register instead.
  mkc_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (RING)
  ) u_ring (
    .clk       (clk),
    .wr_en_i   (push),
    .wr_addr_i (write_ptr_q),
    .wr_data_i (in_data),
    .rd_en_i   (~fresh),
    .rd_addr_i (read_ptr_d),
    .rd_data_o (ring_read)
  );

  assign fresh = push & (write_ptr_q == read_ptr_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh) begin
      fresh_data_q <= in_data;
    end
  end

  // VERDICT RING
  // Verdicts come in arrival order a fixed number of cycles after their messages, so the
  // oldest one belongs to the head. A head without one takes the verdict given this cycle.
  logic [MARK_W-1:0]       marks_q [DEPTH];
  logic [MARK_PTR_W-1:0]   mark_read_ptr_q;
  logic [MARK_PTR_W-1:0]   mark_write_ptr_q;
  logic [MARK_LEVEL_W-1:0] mark_level_q;
  logic                    marks_empty;
  logic                    mark_push;
  logic                    mark_pop;

  function automatic logic [MARK_PTR_W-1:0] advance_mark(logic [MARK_PTR_W-1:0] ptr);
    return (ptr == MARK_PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign marks_empty = (mark_level_q == '0);
  assign head_marked = head_valid_q & (~marks_empty | mark_valid);
  assign head_mark   = marks_empty ? mark : marks_q[mark_read_ptr_q];
  assign mark_pop    = ~flush & take & ~marks_empty;
  assign mark_push   = ~flush & mark_valid & ~(take & marks_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_read_ptr_q  <= '0;
      mark_write_ptr_q <= '0;
      mark_level_q     <= '0;
    end else if (flush) begin
      mark_read_ptr_q  <= '0;
      mark_write_ptr_q <= '0;
      mark_level_q     <= '0;
    end else begin
      if (mark_push) begin
        mark_write_ptr_q <= advance_mark(mark_write_ptr_q);
      end
      if (mark_pop) begin
        mark_read_ptr_q <= advance_mark(mark_read_ptr_q);
      end
      if (mark_push != mark_pop) begin
        mark_level_q <= mark_push ? mark_level_q + 1'b1 : mark_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mark_push) begin
      marks_q[mark_write_ptr_q] <= mark;
    end
  end

endmodule
