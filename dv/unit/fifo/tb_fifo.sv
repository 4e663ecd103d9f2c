// FIFO against a queue model under random push and pop.
module tb_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 5;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [2:0]       level;
  logic [WIDTH-1:0] model [$];
  int unsigned      errors = 0;
  int unsigned      pops = 0;
  int unsigned      seed;

  always #5 clk = ~clk;

  mkc_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .level     (level)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < 50000; cycle++) begin
      // bursts of pushing and draining so both full and empty are reached
      in_valid  = ($urandom_range(99) < ((cycle / 500) % 2 ? 80 : 30));
      in_data   = WIDTH'($urandom);
      out_ready = ($urandom_range(99) < ((cycle / 500) % 2 ? 30 : 80));
      @(negedge clk);
      if (out_valid != (model.size() != 0) || in_ready != (model.size() != DEPTH)
          || level != 3'(model.size())) begin
        $display("ERROR cycle %0d flags: valid %b ready %b level %0d model %0d", cycle, out_valid,
                 in_ready, level, model.size());
        errors++;
      end
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          $display("ERROR cycle %0d data %h expected %h", cycle, out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
      @(posedge clk);
      #1;
    end

    if (errors == 0 && pops > 10000) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d pops", errors, pops);
    $finish;
  end

endmodule
