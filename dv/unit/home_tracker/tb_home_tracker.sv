// Tracker unit testbench, sized by the home configuration of its run.
module tb_home_tracker #(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8
);

  logic        finished;
  int unsigned failures;

  mkc_hn_tracker_harness #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_harness (
    .finished (finished),
    .failures (failures)
  );

  // The harness clears its flags in its own first cycle. A tracker that never frees costs
  // every later flow its full cycle limit, so the run stops once the errors pile up.
  localparam int unsigned ERROR_LIMIT = 10;

  initial begin
    #1;
    fork
      wait (finished === 1'b1);
      wait (failures >= ERROR_LIMIT);
      #50_000_000;
    join_any
    if (finished !== 1'b1 && failures >= ERROR_LIMIT) begin
      $display("TEST FAILED: stopped after %0d errors", failures);
    end else if (finished !== 1'b1) begin
      $display("TEST FAILED: the flows did not finish");
    end else if (failures != 0) begin
      $display("TEST FAILED: %0d errors", failures);
    end else begin
      $display("RESULT cycles %0d flows %0d", u_harness.cycle, u_harness.flows_done);
      $display("TEST PASSED");
    end
    $finish;
  end

  // The filter geometry, slices and tag count belong to other units.
  logic unused_parameters;
  assign unused_parameters = ^{IO_WRITE_TAGS, SF_SETS, SF_WAYS, NUM_SLICES};

endmodule
