// Checker for the read burst table: entry reuse, untagged beat counts and the stream busy vector.
module mkc_rt_burst_table_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  localparam int unsigned BURST_BEATS_W  = LEN_W + 1
) (
  input logic                       clk,
  input logic                       rst_n,
  input mkc_burst_alloc_t           fe_all_rburst_alloc,
  input mkc_rd_alloc_t              fe_all_rd_alloc,
  input mkc_idx_event_t             rp_bt_burst_retire,
  input logic [NUM_RD_TRACKERS-1:0] untagged_pick,
  input logic [NUM_RD_TRACKERS-1:0] live_q,
  input mkc_stream_t                stream_q [NUM_RD_TRACKERS],
  input logic [NUM_RD_TRACKERS-1:0] untagged_q,
  input logic [BURST_BEATS_W-1:0]   untagged_beats_q [NUM_RD_TRACKERS],
  input logic [NUM_STREAMS-1:0]     bt_stream_busy
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;

  // ENTRY REUSE
  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rburst_alloc.valid |-> (32'(fe_all_rburst_alloc.burst) < NRD)
                                  && !live_q[fe_all_rburst_alloc.burst]);
  retire_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rp_bt_burst_retire.valid |-> (32'(rp_bt_burst_retire.tag) < NRD)
                                 && live_q[rp_bt_burst_retire.tag]);
  op_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid |-> (32'(fe_all_rd_alloc.burst) < NRD) && live_q[fe_all_rd_alloc.burst]);

  // UNTAGGED BEATS
  // Beats of untagged ops since the burst started or last picked an untagged line.
  int unsigned beats_model[NRD];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NRD; b++) begin
        beats_model[b] <= 0;
      end
    end else begin
      for (int unsigned b = 0; b < NRD; b++) begin
        automatic int unsigned count = beats_model[b];
        if ((fe_all_rburst_alloc.valid && fe_all_rburst_alloc.burst == mkc_idx_t'(b))
            || untagged_pick[b]) begin
          count = 0;
        end
        if (fe_all_rd_alloc.valid && !fe_all_rd_alloc.has_tag
            && fe_all_rd_alloc.burst == mkc_idx_t'(b)) begin
          count += int'(fe_all_rd_alloc.beats_first) + int'(fe_all_rd_alloc.beats_second);
        end
        beats_model[b] <= count;
      end
    end
  end

  for (genvar b = 0; b < NRD; b++) begin : g_entry
    untagged_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      untagged_q[b] |-> 32'(untagged_beats_q[b]) == beats_model[b]);
  end

  // A second untagged op of a burst before the burst is picked
  logic untagged_adds;

  assign untagged_adds = fe_all_rd_alloc.valid & ~fe_all_rd_alloc.has_tag
                       & untagged_q[fe_all_rd_alloc.burst] & ~untagged_pick[fe_all_rd_alloc.burst];

  cover_untagged_ops_accumulate :
  cover property (@(posedge clk) disable iff (!rst_n) untagged_adds);

  // REACH COUNTS
  // Directed top-level tests read these by hierarchical name to show that they hit their corner.
  int unsigned reach_untagged_ops_accumulate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_untagged_ops_accumulate <= 0;
    end else if (untagged_adds) begin
      reach_untagged_ops_accumulate <= reach_untagged_ops_accumulate + 1;
    end
  end

  // STREAM BUSY
  logic [NUM_STREAMS-1:0] busy_model;

  always_comb begin
    busy_model = '0;
    for (int unsigned b = 0; b < NRD; b++) begin
      if (live_q[b] && 32'(stream_q[b]) < NUM_STREAMS) begin
        busy_model[stream_q[b]] = 1'b1;
      end
    end
  end

  stream_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bt_stream_busy == busy_model);

endmodule

bind mkc_rt_burst_table mkc_rt_burst_table_checker #(
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS)
) u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .fe_all_rburst_alloc (fe_all_rburst_alloc),
  .fe_all_rd_alloc     (fe_all_rd_alloc),
  .rp_bt_burst_retire  (rp_bt_burst_retire),
  .untagged_pick       (untagged_pick),
  .live_q              (live_q),
  .stream_q            (stream_q),
  .untagged_q          (untagged_q),
  .untagged_beats_q    (untagged_beats_q),
  .bt_stream_busy      (bt_stream_busy)
);
