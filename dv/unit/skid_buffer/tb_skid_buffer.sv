// Skid buffer keeps order and loses nothing under random valid and ready.
module tb_skid_buffer;

  localparam int unsigned WIDTH = 16;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] sent [$];
  int unsigned      errors = 0;
  int unsigned      received = 0;
  int unsigned      full_rate = 0;
  int unsigned      seed;

  always #5 clk = ~clk;

  mkc_skid_buffer #(
    .WIDTH(WIDTH)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data)
  );

  initial begin
    logic [WIDTH-1:0] next_value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n      = 1'b0;
    in_valid   = 1'b0;
    out_ready  = 1'b0;
    next_value = '0;
    in_data    = '0;
    @(posedge clk);
    // valid is offered from the first cycle after reset; ready follows a cycle later
    #1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < 40000; cycle++) begin
      if (!in_valid || in_ready) begin
        in_valid = (cycle >= 30000) || ($urandom_range(99) < 70);
        in_data  = next_value;
      end
      out_ready = (cycle >= 30000) || ($urandom_range(99) < 60);
      @(negedge clk);
      if (out_valid && out_ready) begin
        if (sent.size() == 0 || out_data !== sent[0]) begin
          $display("ERROR cycle %0d data %h expected %h", cycle, out_data,
                   sent.size() ? sent[0] : 'x);
          errors++;
        end else begin
          void'(sent.pop_front());
        end
        received++;
        if (cycle >= 30010) full_rate++;
      end
      if (in_valid && in_ready) begin
        sent.push_back(in_data);
        next_value++;
      end
      @(posedge clk);
      #1;
    end

    // the last stretch runs with both sides always ready: one transfer per cycle
    if (errors == 0 && received > 20000 && full_rate >= 9980) $display("TEST PASSED");
    else
      $display(
          "TEST FAILED: %0d errors, %0d received, %0d at full rate", errors, received, full_rate
      );
    $finish;
  end

endmodule
