// Bit flips written into the behavioral storage of the SECDED buffers, for error injection tests.

// USING THE HOOK
// The top-level bench reaches the hook through the instance bound into the DUT:
//
//   u_dut.u_ram_inject.mkc_tb_inject_wbuf(slot, row, bit_a, bit_b);
//   u_dut.u_ram_inject.mkc_tb_inject_rbuf(read_tracker_index, row, bit_a, bit_b);
//
// A call arms one injection and returns at once. The flip is applied on the falling clock edge
// after the next write of that row into the buffer, so it lands after the line is written and
// before any read of it. A later call replaces an armed injection that has not fired yet.
//
// - slot is the write tag (fabric tag of the write), read_tracker_index the read tag counted
//   from 0 (fabric tag minus NUM_WR_TRACKERS). -1 arms on the next write of any tag.
// - row is the data row of the line: always 0 at DATA_WIDTH 512, 0 or 1 at 256 (bit 5 of the
//   address). -1 accepts either row.
// - bit_a and bit_b number the bits of the stored row. Bit n below DATA_WIDTH is data bit n,
//   which sits in SECDED chunk n / 64. Bit DATA_WIDTH + 8 * k + j is check bit j of chunk k.
//   bit_b = -1 flips one bit, giving a corrected single-bit error. Two bits of one chunk (one
//   72-bit codeword) give a double-bit error, and two bits of different chunks two single-bit
//   errors.
// - The write buffer ignores errors in a chunk without a strobed byte, so a partial write needs
//   the flip in a strobed chunk to raise ERR_WBUF_DED or EVT_WBUF_SEC.
//
// mkc_tb_wbuf_injected() and mkc_tb_rbuf_injected() count the flips applied so far, and
// mkc_tb_wbuf_last_slot() and mkc_tb_rbuf_last_index() give the tag of the last one. The hook
// needs the behavioral RAM, so it stops the run in a build with MKC_ASAP7_MACROS.

// RAM HOOK
module mkc_ram_inject #(
  parameter int unsigned WIDTH  = 576,
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk,
  input logic              wr_en_i,
  input logic [ADDR_W-1:0] wr_addr_i
);

  bit                armed;
  int                armed_tag;          // -1 for any
  int                armed_row;          // -1 for any
  int unsigned       armed_rows;
  logic [WIDTH-1:0]  armed_mask;
  bit                pending;
  logic [ADDR_W-1:0] pending_address;
  logic [WIDTH-1:0]  pending_mask;
  int unsigned       injected;
  int unsigned       last_address;

  initial begin
    armed    = 1'b0;
    pending  = 1'b0;
    injected = 0;
  end

  // The address of a row is tag * rows + row.
  function automatic void arm(int tag, int row, int unsigned rows, logic [WIDTH-1:0] mask);
`ifdef MKC_ASAP7_MACROS
    $fatal(1, "mkc_ram_inject: the RAM is built from macros, no behavioral storage to flip");
`endif
    armed      = 1'b1;
    armed_tag  = tag;
    armed_row  = row;
    armed_rows = rows;
    armed_mask = mask;
  endfunction

  function automatic bit address_hit(logic [ADDR_W-1:0] address);
    int unsigned value;
    value = int'(address);
    return (armed_tag < 0 || value / armed_rows == armed_tag)
        && (armed_row < 0 || value % armed_rows == armed_row);
  endfunction

  always @(posedge clk) begin
    if (armed && wr_en_i && address_hit(wr_addr_i)) begin
      armed           = 1'b0;
      pending         = 1'b1;
      pending_address = wr_addr_i;
      pending_mask    = armed_mask;
    end
  end

`ifndef MKC_ASAP7_MACROS
  // The flip is a second writer of the storage, on the other clock edge.
  /* verilator lint_off MULTIDRIVEN */
  always @(negedge clk) begin
    if (pending) begin
      pending = 1'b0;
      injected++;
      last_address = int'(pending_address);
      g_behavioral.memory_q[pending_address] <= g_behavioral.memory_q[pending_address] ^ pending_mask;
    end
  end
  /* verilator lint_on MULTIDRIVEN */
`endif

endmodule

bind mkc_ram_1r1w mkc_ram_inject #(
  .WIDTH  (WIDTH),
  .DEPTH  (DEPTH),
  .ADDR_W (ADDR_W)
) u_ram_inject (
  .clk       (clk),
  .wr_en_i   (wr_en_i),
  .wr_addr_i (wr_addr_i)
);

// TOP-LEVEL API
module mkc_iocu_inject #(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96
);

  localparam int unsigned ROWS = 512 / DATA_WIDTH;
  localparam int unsigned WORD_W = DATA_WIDTH + (DATA_WIDTH / 64) * 8;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t flip_mask(int bit_a, int bit_b);
    word_t mask;
    mask = '0;
    if (bit_a < 0 || bit_a >= int'(WORD_W) || bit_b >= int'(WORD_W) || bit_a == bit_b) begin
      $fatal(1, "mkc_ram_inject: bits %0d and %0d outside a %0d-bit row or equal", bit_a, bit_b,
             WORD_W);
    end
    mask[bit_a] = 1'b1;
    if (bit_b >= 0) mask[bit_b] = 1'b1;
    return mask;
  endfunction

  function automatic void check_target(int tag, int row, int unsigned trackers, string name);
    if (tag >= int'(trackers) || row >= int'(ROWS)) begin
      $fatal(1, "mkc_ram_inject: %s tag %0d row %0d out of range", name, tag, row);
    end
  endfunction

  function automatic void mkc_tb_inject_wbuf(int slot, int row, int bit_a, int bit_b = -1);
    check_target(slot, row, NUM_WR_TRACKERS, "wbuf");
    u_frontend.u_wbuf.u_ram.u_ram_inject.arm(slot, row, ROWS, flip_mask(bit_a, bit_b));
  endfunction

  function automatic void mkc_tb_inject_rbuf(int read_tracker_index, int row, int bit_a,
                                             int bit_b = -1);
    check_target(read_tracker_index, row, NUM_RD_TRACKERS, "rbuf");
    u_rd_tracker.u_buffer.u_ram.u_ram_inject.arm(read_tracker_index, row, ROWS, flip_mask(
                                                 bit_a, bit_b));
  endfunction

  function automatic int unsigned mkc_tb_wbuf_injected();
    return u_frontend.u_wbuf.u_ram.u_ram_inject.injected;
  endfunction

  function automatic int unsigned mkc_tb_rbuf_injected();
    return u_rd_tracker.u_buffer.u_ram.u_ram_inject.injected;
  endfunction

  function automatic int mkc_tb_wbuf_last_slot();
    return int'(u_frontend.u_wbuf.u_ram.u_ram_inject.last_address) / int'(ROWS);
  endfunction

  function automatic int mkc_tb_rbuf_last_index();
    return int'(u_rd_tracker.u_buffer.u_ram.u_ram_inject.last_address) / int'(ROWS);
  endfunction

endmodule

bind mkc_iocu mkc_iocu_inject #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS)
) u_ram_inject ();
