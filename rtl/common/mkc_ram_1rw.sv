// One-port RAM wrapper with a registered read, behavioral or tiled from ASAP7 fakeram macros.
module mkc_ram_1rw #(
  parameter int unsigned WIDTH = 50,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en_i,       // one access, read unless wr_en_i
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  output logic [WIDTH-1:0]  rd_data_o   // valid in the cycle after a read only
);

  // MACRO SELECTION
  // The flow refuses memories above 4096 bits, so those are built from one-port fakeram macros,
  // 128 rows deep where that is enough and 256 rows otherwise.
`ifdef MKC_ASAP7_MACROS
  localparam bit USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ROWS = (DEPTH <= 128) ? 128 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_ROWS);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (USE_MACROS) begin : g_macros
    logic [PADDED_W-1:0]     write_padded;
    logic [PADDED_W-1:0]     read_bank [BANKS];
    logic [BANK_W-1:0]       read_bank_q;
    logic [MACRO_ADDR_W-1:0] row;
    logic [BANK_W-1:0]       bank;

    assign write_padded = PADDED_W'(wr_data_i);

    if (BANKS > 1) begin : g_split
      assign row  = addr_i[MACRO_ADDR_W-1:0];
      assign bank = BANK_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_whole
      assign row  = MACRO_ADDR_W'(addr_i);
      assign bank = '0;
    end

    always_ff @(posedge clk) begin
      if (en_i && !wr_en_i) begin
        read_bank_q <= bank;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_ROWS == 128) begin : g_short
          fakeram7_128x64 u_macro (
            .clk     (clk),
            .ce_in   (en_i && bank == BANK_W'(b)),
            .we_in   (wr_en_i),
            .addr_in (row),
            .wd_in   (write_padded[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (read_bank[b][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end else begin : g_tall
          fakeram_256x64 u_macro (
            .clk     (clk),
            .ce_in   (en_i && bank == BANK_W'(b)),
            .we_in   (wr_en_i),
            .addr_in (row),
            .wd_in   (write_padded[c*MACRO_WIDTH +: MACRO_WIDTH]),
            .rd_out  (read_bank[b][c*MACRO_WIDTH +: MACRO_WIDTH])
          );
        end
      end
    end

    assign rd_data_o = WIDTH'(read_bank[read_bank_q]);
  end else begin : g_behavioral
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en_i && wr_en_i) begin
        memory_q[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (en_i && !wr_en_i) begin
        rd_data_o <= memory_q[addr_i];
      end
    end
  end

endmodule
