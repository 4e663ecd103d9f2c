// Checker for the home data buffer: write and read handshakes, read slots and response timing.
module mkc_hn_data_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4
) (
  input logic                  clk,
  input logic                  rst_n,
  input mkc_hn_dbuf_write_t    in_dt_write,
  input logic                  dt_in_write_ready,
  input mkc_hn_mem_beat_t      mem_all_r_q,
  input mkc_hn_dbuf_written_t  dt_all_written,
  input mkc_hn_dbuf_read_t     eg_dt_read,
  input logic                  dt_eg_read_ready,
  input mkc_hn_dbuf_response_t dt_eg_response_q,
  input mkc_hn_dbuf_read_t     mem_dt_read,
  input logic                  dt_mem_read_ready,
  input mkc_hn_dbuf_response_t dt_mem_response_q
);

  function automatic logic known(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < HOME_TRACKERS;
      HN_KIND_IO_WRITE: return int'(id.index) < IO_WRITE_TRACKERS;
      HN_KIND_EVICT:    return int'(id.index) < EVICT_TRACKERS;
      default:          return 1'b0;
    endcase
  endfunction

  logic egress_take;
  logic memory_take;

  assign egress_take = eg_dt_read.valid & dt_eg_read_ready;
  assign memory_take = mem_dt_read.valid & dt_mem_read_ready;

  // RESPONSE SHADOW
  // Takes shifted by their latency: two cycles, three for a merge.
  logic [2:0] egress_plain_q;
  logic [2:0] egress_merge_q;
  logic [2:0] memory_plain_q;
  logic [2:0] memory_merge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_plain_q <= '0;
      egress_merge_q <= '0;
      memory_plain_q <= '0;
      memory_merge_q <= '0;
    end else begin
      egress_plain_q <= {egress_plain_q[1:0], egress_take & ~eg_dt_read.merge};
      egress_merge_q <= {egress_merge_q[1:0], egress_take & eg_dt_read.merge};
      memory_plain_q <= {memory_plain_q[1:0], memory_take & ~mem_dt_read.merge};
      memory_merge_q <= {memory_merge_q[1:0], memory_take & mem_dt_read.merge};
    end
  end

  // WRITE PORT
  property p_write_ready;
    @(posedge clk) disable iff (!rst_n) dt_in_write_ready == !mem_all_r_q.valid;
  endproperty
  assert property (p_write_ready)
  else $error("data buffer: ingress write ready while no R beat has the port, or the reverse");

  // A link reset may withdraw a waiting bridge write, whose transaction it abandons. The
  // ingress checker ties the withdrawal to the link reset.
  property p_write_hold;
    @(posedge clk) disable iff (!rst_n)
    in_dt_write.valid && !dt_in_write_ready && in_dt_write.source != DATA_SRC_IO_WRITE |=>
        in_dt_write.valid && $stable(
        in_dt_write
    );
  endproperty
  assert property (p_write_hold)
  else $error("data buffer: ingress write changed before it was taken");

  property p_io_write_hold;
    @(posedge clk) disable iff (!rst_n)
    in_dt_write.valid && !dt_in_write_ready && in_dt_write.source == DATA_SRC_IO_WRITE |=>
        $stable(
        in_dt_write
    ) || !in_dt_write.valid || in_dt_write.source != DATA_SRC_IO_WRITE;
  endproperty
  assert property (p_io_write_hold)
  else $error("data buffer: bridge write replaced by another bridge write before it was taken");

  property p_written;
    @(posedge clk) disable iff (!rst_n)
    dt_all_written.valid == (mem_all_r_q.valid || in_dt_write.valid);
  endproperty
  assert property (p_written)
  else $error("data buffer: write event without a write, or a write without its event");

  property p_write_known;
    @(posedge clk) disable iff (!rst_n) dt_all_written.valid |-> known(
        dt_all_written.id
    );
  endproperty
  assert property (p_write_known)
  else $error("data buffer: write for a tracker outside the configuration");

  // READ PORT
  property p_one_take;
    @(posedge clk) disable iff (!rst_n) !(egress_take && memory_take);
  endproperty
  assert property (p_one_take)
  else $error("data buffer: two reads taken in one cycle");

  property p_egress_hold;
    @(posedge clk) disable iff (!rst_n)
    eg_dt_read.valid && !dt_eg_read_ready |=> eg_dt_read.valid && $stable(
        eg_dt_read
    );
  endproperty
  assert property (p_egress_hold)
  else $error("data buffer: egress read changed before it was taken");

  property p_memory_hold;
    @(posedge clk) disable iff (!rst_n)
    mem_dt_read.valid && !dt_mem_read_ready |=> mem_dt_read.valid && $stable(
        mem_dt_read
    );
  endproperty
  assert property (p_memory_hold)
  else $error("data buffer: memory port read changed before it was taken");

  property p_merge_slot;
    @(posedge clk) disable iff (!rst_n)
    egress_merge_q[0] || memory_merge_q[0] |-> !dt_eg_read_ready && !dt_mem_read_ready;
  endproperty
  assert property (p_merge_slot)
  else $error("data buffer: read taken in the second slot of a merge");

  property p_merge_write;
    @(posedge clk) disable iff (!rst_n)
    (eg_dt_read.valid && eg_dt_read.merge) || (mem_dt_read.valid && mem_dt_read.merge) |->
        (eg_dt_read.valid && eg_dt_read.merge ? eg_dt_read.id.kind : mem_dt_read.id.kind) ==
        HN_KIND_IO_WRITE;
  endproperty
  assert property (p_merge_write)
  else $error("data buffer: merge read for a tracker without an old line");

  property p_read_known;
    @(posedge clk) disable iff (!rst_n) (!eg_dt_read.valid || known(
        eg_dt_read.id
    )) && (!mem_dt_read.valid || known(
        mem_dt_read.id
    ));
  endproperty
  assert property (p_read_known)
  else $error("data buffer: read for a tracker outside the configuration");

  // Round robin with a merge's second slot leaves a waiting read at most three cycles.
  logic [2:0] egress_wait_q;
  logic [2:0] memory_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_wait_q <= '0;
      memory_wait_q <= '0;
    end else begin
      egress_wait_q <= (eg_dt_read.valid && !dt_eg_read_ready) ? egress_wait_q + 1'b1 : '0;
      memory_wait_q <= (mem_dt_read.valid && !dt_mem_read_ready) ? memory_wait_q + 1'b1 : '0;
    end
  end

  property p_read_wait;
    @(posedge clk) disable iff (!rst_n) egress_wait_q < 3'd4 && memory_wait_q < 3'd4;
  endproperty
  assert property (p_read_wait)
  else $error("data buffer: a read waited past its round-robin turn");

  // RESPONSES
  property p_egress_response;
    @(posedge clk) disable iff (!rst_n)
    dt_eg_response_q.valid == (egress_plain_q[1] || egress_merge_q[2]);
  endproperty
  assert property (p_egress_response)
  else $error("data buffer: egress response not two cycles after its read (three for a merge)");

  property p_memory_response;
    @(posedge clk) disable iff (!rst_n)
    dt_mem_response_q.valid == (memory_plain_q[1] || memory_merge_q[2]);
  endproperty
  assert property (p_memory_response)
  else $error("data buffer: memory response not two cycles after its read (three for a merge)");

  property p_one_response;
    @(posedge clk) disable iff (!rst_n) !(dt_eg_response_q.valid && dt_mem_response_q.valid);
  endproperty
  assert property (p_one_response)
  else $error("data buffer: two responses in one cycle");

endmodule

bind mkc_hn_data mkc_hn_data_checker #(
  .HOME_TRACKERS     (HOME_TRACKERS),
  .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
  .EVICT_TRACKERS    (EVICT_TRACKERS)
) u_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .in_dt_write       (in_dt_write),
  .dt_in_write_ready (dt_in_write_ready),
  .mem_all_r_q       (mem_all_r_q),
  .dt_all_written    (dt_all_written),
  .eg_dt_read        (eg_dt_read),
  .dt_eg_read_ready  (dt_eg_read_ready),
  .dt_eg_response_q  (dt_eg_response_q),
  .mem_dt_read       (mem_dt_read),
  .dt_mem_read_ready (dt_mem_read_ready),
  .dt_mem_response_q (dt_mem_response_q)
);
