// RAM wrapper against an array model, in the shapes the buffers use.
module tb_ram;

  int unsigned errors = 0;
  int unsigned seed;
  logic        clk = 1'b0;

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  mkc_tb_ram_shape #(
    .WIDTH(576),
    .DEPTH(64)
  ) u_write_buffer (
    .clk(clk),
    .errors_o()
  );
  mkc_tb_ram_shape #(
    .WIDTH(576),
    .DEPTH(96)
  ) u_read_buffer (
    .clk(clk),
    .errors_o()
  );
  mkc_tb_ram_shape #(
    .WIDTH(288),
    .DEPTH(192)
  ) u_narrow (
    .clk(clk),
    .errors_o()
  );
  mkc_tb_ram_shape #(
    .WIDTH(576),
    .DEPTH(8)
  ) u_small (
    .clk(clk),
    .errors_o()
  );

  initial begin
    #2_000_000;
    errors = u_write_buffer.errors + u_read_buffer.errors + u_narrow.errors + u_small.errors;
    if (errors == 0 && u_write_buffer.reads > 1000 && u_narrow.reads > 1000)
      $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule

// One RAM shape with its own model, random writes and reads on distinct rows.
module mkc_tb_ram_shape #(
  parameter int unsigned WIDTH = 576,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic clk,
  output int   errors_o
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rd_data;
  logic [WIDTH-1:0]  model [DEPTH];
  logic [DEPTH-1:0]  written = '0;
  int unsigned       errors = 0;
  int unsigned       reads = 0;

  assign errors_o = int'(errors);

  mkc_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk       (clk),
    .wr_en_i   (wr_en),
    .wr_addr_i (wr_addr),
    .wr_data_i (wr_data),
    .rd_en_i   (rd_en),
    .rd_addr_i (rd_addr),
    .rd_data_o (rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  initial begin
    logic              pending = 1'b0;
    logic [WIDTH-1:0]  expected;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    forever begin
      @(negedge clk);
      if (pending) begin
        if (rd_data !== expected) begin
          $display("ERROR %0dx%0d row read %h expected %h", DEPTH, WIDTH, rd_data, expected);
          errors++;
        end
        reads++;
      end else if (reads != 0 && rd_data !== expected) begin
        // the read port holds its last word while no read is issued
        $display("ERROR %0dx%0d read data changed without a read", DEPTH, WIDTH);
        errors++;
      end
      wr_en   = ($urandom_range(1) == 1);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_en   = written[rd_addr] && ($urandom_range(3) != 0) && !(wr_en && wr_addr == rd_addr);
      pending = rd_en;
      if (rd_en) expected = model[rd_addr];
      @(posedge clk);
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
  end

endmodule
