// 1R1W RAM wrapper with a registered read port, behavioral or tiled from ASAP7 register files.
module mkc_ram_1r1w #(
  parameter int unsigned WIDTH = 576,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o
);

  // MACRO SELECTION
  // The flow refuses memories above 4096 bits, so those are built from fakeregfile macros.
`ifdef MKC_ASAP7_MACROS
  localparam bit USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ROWS = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_ROWS);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (USE_MACROS) begin : g_macros
    logic [PADDED_W-1:0]     write_padded;
    logic [PADDED_W-1:0]     read_bank [BANKS];
    logic [BANK_W-1:0]       read_bank_q;
    logic [MACRO_ADDR_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] read_row;
    logic [BANK_W-1:0]       write_bank;
    logic [BANK_W-1:0]       read_bank_sel;

    assign write_padded = PADDED_W'(wr_data_i);

    // Address split into bank and row; a single bank uses the whole address as the row.
    if (BANKS > 1) begin : g_split
      assign write_row     = wr_addr_i[MACRO_ADDR_W-1:0];
      assign read_row      = rd_addr_i[MACRO_ADDR_W-1:0];
      assign write_bank    = BANK_W'(wr_addr_i >> MACRO_ADDR_W);
      assign read_bank_sel = BANK_W'(rd_addr_i >> MACRO_ADDR_W);
    end else begin : g_whole
      assign write_row     = MACRO_ADDR_W'(wr_addr_i);
      assign read_row      = MACRO_ADDR_W'(rd_addr_i);
      assign write_bank    = '0;
      assign read_bank_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        read_bank_q <= read_bank_sel;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_ROWS == 64) begin : g_small
          fakeregfile_64x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .wen_in    (wr_en_i && write_bank == BANK_W'(b)),
            .ren_in    (rd_en_i && read_bank_sel == BANK_W'(b)),
            .waddr_in  (write_row),
            .raddr_in  (read_row),
            .wdata_in  (write_padded[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rdata_out (read_bank[b][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else begin : g_large
          fakeregfile_128x64 u_macro (
            .rclk      (clk),
            .wclk      (clk),
            .wen_in    (wr_en_i && write_bank == BANK_W'(b)),
            .ren_in    (rd_en_i && read_bank_sel == BANK_W'(b)),
            .waddr_in  (write_row),
            .raddr_in  (read_row),
            .wdata_in  (write_padded[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .wmask_in  ({MACRO_WIDTH{1'b1}}),
            .rdata_out (read_bank[b][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end
      end
    end

    assign rd_data_o = WIDTH'(read_bank[read_bank_q]);
  end else begin : g_behavioral
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        memory_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= memory_q[rd_addr_i];
      end
    end
  end

endmodule
