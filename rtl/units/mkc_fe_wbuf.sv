// Write buffer: one SECDED-protected line per write tag, with its byte mask, poison and stream.
module mkc_fe_wbuf
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Upper tag bits are zero below 128 trackers, and the row index and read
  // beat are always zero at 512 bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // ROW WRITE
  input  logic                  row_write,
  input  mkc_idx_t              row_tag,
  input  logic                  row_index,
  input  logic [DATA_WIDTH-1:0] row_data,

  // LINE WRITE
  input  logic                  line_write,
  input  mkc_idx_t              line_tag,
  input  logic [LINE_BYTES-1:0] line_mask,
  input  logic [CHUNKS-1:0]     line_poison,
  input  mkc_stream_t           line_stream,

  // READ PORT
  input  logic                  fp_fe_wbuf_rd_valid,
  input  mkc_idx_t              fp_fe_wbuf_rd_tag,
  input  logic                  fp_fe_wbuf_rd_beat,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  fe_fp_wbuf_valid_q,
  output logic [DATA_WIDTH-1:0] fe_fp_wbuf_data_q,
  output logic [STRB_W-1:0]     fe_fp_wbuf_mask_q,
  output logic [POISON_W-1:0]   fe_fp_wbuf_poison_q,
  output logic [POISON_W-1:0]   fe_fp_wbuf_ded_q,
  output mkc_err_event_t        sec_event_q
);

  localparam int unsigned ROWS = LINE_BYTES / STRB_W;
  localparam int unsigned DEPTH = NUM_WR_TRACKERS * ROWS;
  localparam int unsigned SLOT_W = $clog2(NUM_WR_TRACKERS);
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHECK_BITS = POISON_W * CHECK_W;
  localparam int unsigned WORD_W = DATA_WIDTH + CHECK_BITS;

  typedef struct packed {
    mkc_stream_t           stream;
    logic [CHUNKS-1:0]     poison;
    logic [LINE_BYTES-1:0] mask;
  } line_info_t;

  logic [CHECK_BITS-1:0] write_check;
  logic [RAM_ADDR_W-1:0] write_addr;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic [WORD_W-1:0]     read_word;
  line_info_t            write_info;
  line_info_t            read_info;

  // read pipeline: s1 RAM outputs, s2 registered, then decoded into the outputs
  logic                  valid_s1_q;
  mkc_idx_t              tag_s1_q;
  logic                  valid_s2_q;
  mkc_idx_t              tag_s2_q;
  logic [STRB_W-1:0]     mask_s2_q;
  logic [POISON_W-1:0]   poison_s2_q;
  mkc_stream_t           stream_s2_q;
  logic [WORD_W-1:0]     word_s2_q;
  logic [STRB_W-1:0]     read_mask;
  logic [POISON_W-1:0]   read_poison;
  logic [DATA_WIDTH-1:0] corrected;
  logic [POISON_W-1:0]   chunk_enabled;
  logic [POISON_W-1:0]   chunk_single;
  logic [POISON_W-1:0]   chunk_double;

  // ROW ADDRESS AND MASK SELECT
  if (ROWS == 1) begin : g_one_row
    assign write_addr  = RAM_ADDR_W'(row_tag[SLOT_W-1:0]);
    assign read_addr   = RAM_ADDR_W'(fp_fe_wbuf_rd_tag[SLOT_W-1:0]);
    assign read_mask   = read_info.mask;
    assign read_poison = read_info.poison;
  end else begin : g_two_rows
    logic beat_s1_q;

    always_ff @(posedge clk) begin
      if (fp_fe_wbuf_rd_valid) begin
        beat_s1_q <= fp_fe_wbuf_rd_beat;
      end
    end

    assign write_addr  = {row_tag[SLOT_W-1:0], row_index};
    assign read_addr   = {fp_fe_wbuf_rd_tag[SLOT_W-1:0], fp_fe_wbuf_rd_beat};
    assign read_mask   = beat_s1_q ? read_info.mask[STRB_W+:STRB_W] : read_info.mask[0+:STRB_W];
    assign read_poison = beat_s1_q ? read_info.poison[POISON_W+:POISON_W]
                                   : read_info.poison[0+:POISON_W];
  end

  // ENCODE AND STORE
  for (genvar k = 0; k < POISON_W; k++) begin : g_encode
    mkc_secded_enc u_enc (
      .data_i  (row_data[64*k+:64]),
      .check_o (write_check[CHECK_W*k+:CHECK_W])
    );
  end

  mkc_ram_1r1w #(
    .WIDTH (WORD_W),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk       (clk),
    .wr_en_i   (row_write),
    .wr_addr_i (write_addr),
    .wr_data_i ({write_check, row_data}),
    .rd_en_i   (fp_fe_wbuf_rd_valid),
    .rd_addr_i (read_addr),
    .rd_data_o (read_word)
  );

  // MASK, POISON AND STREAM PER TAG
  // The line is written together with its last row, so a read in any later
  // cycle finds both in their RAMs and they come out side by side in s1.
  assign write_info.stream = line_stream;
  assign write_info.poison = line_poison;
  assign write_info.mask   = line_mask;

  mkc_ram_1r1w #(
    .WIDTH ($bits(line_info_t)),
    .DEPTH (NUM_WR_TRACKERS)
  ) u_line_ram (
    .clk       (clk),
    .wr_en_i   (line_write),
    .wr_addr_i (line_tag[SLOT_W-1:0]),
    .wr_data_i (write_info),
    .rd_en_i   (fp_fe_wbuf_rd_valid),
    .rd_addr_i (fp_fe_wbuf_rd_tag[SLOT_W-1:0]),
    .rd_data_o (read_info)
  );

  // READ PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q         <= 1'b0;
      valid_s2_q         <= 1'b0;
      fe_fp_wbuf_valid_q <= 1'b0;
    end else begin
      valid_s1_q         <= fp_fe_wbuf_rd_valid;
      valid_s2_q         <= valid_s1_q;
      fe_fp_wbuf_valid_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_fe_wbuf_rd_valid) begin
      tag_s1_q <= fp_fe_wbuf_rd_tag;
    end
    if (valid_s1_q) begin
      tag_s2_q    <= tag_s1_q;
      mask_s2_q   <= read_mask;
      poison_s2_q <= read_poison;
      stream_s2_q <= read_info.stream;
      word_s2_q   <= read_word;
    end
  end

  // DECODE
  for (genvar k = 0; k < POISON_W; k++) begin : g_decode
    mkc_secded_dec u_dec (
      .data_i   (word_s2_q[64*k+:64]),
      .check_i  (word_s2_q[DATA_WIDTH+CHECK_W*k+:CHECK_W]),
      .data_o   (corrected[64*k+:64]),
      .single_o (chunk_single[k]),
      .double_o (chunk_double[k])
    );
    assign chunk_enabled[k] = |mask_s2_q[8*k+:8];
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      fe_fp_wbuf_data_q   <= corrected;
      fe_fp_wbuf_mask_q   <= mask_s2_q;
      fe_fp_wbuf_poison_q <= poison_s2_q;
      fe_fp_wbuf_ded_q    <= chunk_double & chunk_enabled;
    end
  end

  // CORRECTED ERROR EVENT
  // A chunk without a strobed byte holds no data of the line, so its check bits are ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_event_q <= '0;
    end else begin
      sec_event_q.valid <= valid_s2_q & (|(chunk_single & chunk_enabled));
      if (valid_s2_q) begin
        sec_event_q.kind      <= EVT_WBUF_SEC;
        sec_event_q.stream    <= stream_s2_q;
        sec_event_q.tag_valid <= 1'b1;
        sec_event_q.is_read   <= 1'b0;
        sec_event_q.tag       <= tag_s2_q;
      end
    end
  end

endmodule
