// Where strict read bursts spend the time from AR handshake to their first fabric request.
module mkc_read_probe
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_RD_TRACKERS = 96
) (
  input logic               clk,
  input logic               rst_n,
  input logic               axi_arvalid,
  input logic               axi_arready,
  input mkc_burst_alloc_t   fe_all_rburst_alloc,
  input mkc_burst_release_t oe_fe_rburst_release,
  input mkc_rd_alloc_t      fe_all_rd_alloc,
  input mkc_tag_event_t     fp_all_rd_req_sent
);

  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned STAGES = 8;

  // STAGES
  // 0 AR skid buffer, 1 strict FIFO until the older write bursts are split, 2 wait for a fence
  // queue entry, 3 fence vector not yet clear, 4 clear vector until released, 5 release to the
  // first op offered by the splitter, 6 op waiting for a read tag, 7 op to its first request
  string stage_name [STAGES] = '{"skid", "split_wait", "queue_wait", "fence", "release_wait",
                                 "release_to_split", "tag_wait", "op_to_request"};

  longint         cycle;
  longint         handshakes [$];
  bit             tracked [NR];
  longint         mark [NR][STAGES + 1];
  bit             seen [NR][STAGES + 1];
  int             tag_burst [NR];
  longint         total [STAGES];
  longint         bursts;

  function automatic void stamp(int burst, int stage);
    if (tracked[burst] && !seen[burst][stage]) begin
      seen[burst][stage] = 1'b1;
      mark[burst][stage] = cycle;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handshakes.delete();
      for (int b = 0; b < int'(NR); b++) tracked[b] = 1'b0;
    end else begin
      cycle++;
      if (axi_arvalid && axi_arready) handshakes.push_back(cycle);

      if (fe_all_rburst_alloc.valid && handshakes.size() != 0) begin
        int b;
        b = int'(fe_all_rburst_alloc.burst);
        tracked[b] = !fe_all_rburst_alloc.relaxed && !fe_all_rburst_alloc.err;
        for (int s = 0; s <= int'(STAGES); s++) seen[b][s] = 1'b0;
        seen[b][0] = 1'b1;
        mark[b][0] = handshakes.pop_front();
        stamp(b, 1);
      end

      if (u_order_engine.u_fence.strict_reach) begin
        stamp(int'(u_order_engine.u_fence.strict_burst_q[u_order_engine.u_fence.reached_q]), 2);
      end
      if (u_order_engine.u_fence.u_fence_queue.insert) begin
        stamp(int'(u_order_engine.u_fence.u_fence_queue.insert_burst), 3);
      end
      for (int e = 0; e < int'(FENCE_DEPTH); e++) begin
        if (u_order_engine.u_fence.u_fence_queue.valid_q[e]
            && u_order_engine.u_fence.u_fence_queue.fence_q[e] == '0) begin
          stamp(int'(u_order_engine.u_fence.u_fence_queue.burst_q[e]), 4);
        end
      end
      if (oe_fe_rburst_release.valid) begin
        stamp(int'(oe_fe_rburst_release.burst), 4);
        stamp(int'(oe_fe_rburst_release.burst), 5);
      end
      if (u_frontend.rsplit_valid) begin
        stamp(int'(u_frontend.rsplit_op.burst), 6);
      end
      if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag) begin
        int b;
        b = int'(fe_all_rd_alloc.burst);
        tag_burst[int'(fe_all_rd_alloc.tag)] = tracked[b] && !seen[b][7] ? b : -1;
        stamp(b, 7);
      end
      if (fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend) begin
        int b;
        b = tag_burst[int'(fp_all_rd_req_sent.tag)];
        tag_burst[int'(fp_all_rd_req_sent.tag)] = -1;
        if (b >= 0 && tracked[b] && !seen[b][STAGES]) begin
          stamp(b, STAGES);
          for (int s = 0; s < int'(STAGES); s++) total[s] += mark[b][s+1] - mark[b][s];
          bursts++;
          tracked[b] = 1'b0;
        end
      end
    end
  end

  initial begin
    cycle  = 0;
    bursts = 0;
    for (int s = 0; s < int'(STAGES); s++) total[s] = 0;
    for (int t = 0; t < int'(NR); t++) tag_burst[t] = -1;
  end

  final begin
    if (bursts != 0) begin
      string text;
      longint sum;
      sum  = 0;
      text = "";
      for (int s = 0; s < int'(STAGES); s++) begin
        text = {text, $sformatf(" %s=%0.1f", stage_name[s], real'(total[s]) / real'(bursts))};
        sum += total[s];
      end
      $display("RESULT strict_read_path bursts=%0d ar_to_request=%0.1f%s", bursts,
               real'(sum) / real'(bursts), text);
    end
  end

endmodule

bind mkc_iocu mkc_read_probe #(
  .NUM_RD_TRACKERS(NUM_RD_TRACKERS)
) u_read_probe (
  .clk                  (clk),
  .rst_n                (rst_n),
  .axi_arvalid          (axi_arvalid),
  .axi_arready          (axi_arready),
  .fe_all_rburst_alloc  (fe_all_rburst_alloc),
  .oe_fe_rburst_release (oe_fe_rburst_release),
  .fe_all_rd_alloc      (fe_all_rd_alloc),
  .fp_all_rd_req_sent   (fp_all_rd_req_sent)
);
