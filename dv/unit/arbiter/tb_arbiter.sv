// Round-robin arbiter grants fairly and find-first picks the lowest request.
module tb_arbiter;

  localparam int unsigned N = 11;
  localparam int unsigned IDX_W = $clog2(N);

  logic             clk = 1'b0;
  logic             rst_n;
  logic [N-1:0]     req;
  logic             take;
  logic             valid;
  logic [N-1:0]     grant;
  logic [IDX_W-1:0] index;
  logic             first_valid;
  logic [N-1:0]     first_onehot;
  logic [IDX_W-1:0] first_index;
  int unsigned      waiting [N];
  int unsigned      errors = 0;
  int unsigned      seed;
  int               last_winner;

  always #5 clk = ~clk;

  mkc_rr_arbiter #(
    .N(N)
  ) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (req),
    .take_i  (take),
    .valid_o (valid),
    .grant_o (grant),
    .index_o (index)
  );

  mkc_find_first #(
    .N(N)
  ) u_first (
    .req_i    (req),
    .valid_o  (first_valid),
    .onehot_o (first_onehot),
    .index_o  (first_index)
  );

  // REFERENCE PICKS
  function automatic int lowest(logic [N-1:0] vector);
    for (int i = 0; i < N; i++) if (vector[i]) return i;
    return -1;
  endfunction

  function automatic int next_after(logic [N-1:0] vector, int previous);
    for (int step = 1; step <= N; step++) begin
      int candidate = (previous + step) % N;
      if (vector[candidate]) return candidate;
    end
    return -1;
  endfunction

  initial begin
    int expected;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    req   = '0;
    take  = 1'b0;
    last_winner = N - 1;
    foreach (waiting[i]) waiting[i] = 0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < 30000; cycle++) begin
      req  = N'({$urandom, $urandom}) & N'({$urandom, $urandom});
      take = ($urandom_range(3) != 0);
      @(negedge clk);

      expected = lowest(req);
      if (first_valid != (req != '0) || (req != '0 && (first_index != IDX_W'(expected)
          || first_onehot != (N'(1) << expected)))) begin
        $display("ERROR find-first of %b: index %0d expected %0d", req, first_index, expected);
        errors++;
      end

      // the pointer sits just past the last winner that was taken
      expected = next_after(req, last_winner);
      if (valid && (index != IDX_W'(expected) || grant != (N'(1) << expected))) begin
        $display("ERROR round robin %b after %0d: got %0d expected %0d", req, last_winner, index,
                 expected);
        errors++;
      end
      if (valid && take) last_winner = int'(index);
      @(posedge clk);
      #1;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
