// Read buffer: one RAM row per read tag and data row, SECDED per 64-bit chunk.
module mkc_rt_buffer
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  localparam int unsigned ROW_CHUNKS     = DATA_WIDTH / 64,
  localparam int unsigned ROWS           = LINE_BITS / DATA_WIDTH,
  localparam int unsigned ROW_ADDR_W     = $clog2(NUM_RD_TRACKERS * ROWS)
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // WRITE PORT
  input  logic                    tt_rb_write,
  input  logic [ROW_ADDR_W-1:0]   tt_rb_write_row,
  input  logic [DATA_WIDTH-1:0]   fp_rt_rx_data,

  // READ PORT
  input  logic                    rp_rb_read,
  input  logic [ROW_ADDR_W-1:0]   rp_rb_read_row,
  output logic [DATA_WIDTH-1:0]   rb_rp_data_s2,
  output logic [ROW_CHUNKS-1:0]   rb_rp_single_s2,  // corrected chunks
  output logic [ROW_CHUNKS-1:0]   rb_rp_double_s2   // uncorrectable chunks
);

  localparam int unsigned CHECK_BITS = ROW_CHUNKS * CHECK_W;
  localparam int unsigned WORD_W = DATA_WIDTH + CHECK_BITS;

  // ENCODE
  logic [CHECK_BITS-1:0] write_check;

  for (genvar c = 0; c < ROW_CHUNKS; c++) begin : g_encode
    mkc_secded_enc u_encode (
      .data_i  (fp_rt_rx_data[c*64+:64]),
      .check_o (write_check[c*CHECK_W+:CHECK_W])
    );
  end

  // RAM
  logic [WORD_W-1:0] read_word_s1;

  mkc_ram_1r1w #(
    .WIDTH (WORD_W),
    .DEPTH (NUM_RD_TRACKERS * ROWS)
  ) u_ram (
    .clk       (clk),
    .wr_en_i   (tt_rb_write),
    .wr_addr_i (tt_rb_write_row),
    .wr_data_i ({write_check, fp_rt_rx_data}),
    .rd_en_i   (rp_rb_read),
    .rd_addr_i (rp_rb_read_row),
    .rd_data_o (read_word_s1)
  );

  // OUTPUT REGISTER
  // The macro output is registered before the decoders to keep them off its access time.
  logic              read_s1;
  logic [WORD_W-1:0] read_word_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= rp_rb_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      read_word_s2 <= read_word_s1;
    end
  end

  // DECODE
  for (genvar c = 0; c < ROW_CHUNKS; c++) begin : g_decode
    mkc_secded_dec u_decode (
      .data_i   (read_word_s2[c*64+:64]),
      .check_i  (read_word_s2[DATA_WIDTH+c*CHECK_W+:CHECK_W]),
      .data_o   (rb_rp_data_s2[c*64+:64]),
      .single_o (rb_rp_single_s2[c]),
      .double_o (rb_rp_double_s2[c])
    );
  end

endmodule
