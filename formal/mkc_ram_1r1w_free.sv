// Formal stand-in for the RAM wrapper whose wide read data is left free.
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

  // Rows of 256 bits or more are line data, whose value no control property depends on.
  // Leaving them free also lets every SECDED outcome of the buffers happen. Narrower
  // RAMs hold burst and line control fields and stay real.
  localparam int unsigned FREE_WIDTH = 256;

  if (WIDTH >= FREE_WIDTH) begin : g_free
    (* anyseq *) logic [WIDTH-1:0] free_data;

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= free_data;
      end
    end
  end else begin : g_real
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
