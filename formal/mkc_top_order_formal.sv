// Formal harness for write commit order and the failure rule at the top-level ports.
module mkc_top_order_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 256,
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2,
  parameter int unsigned NUM_SLICES      = 2,
  parameter int unsigned MAX_LEN         = 1,
  parameter bit          READS           = 1'b1,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI
  input  logic                  axi_awvalid,
  input  logic [ID_W-1:0]       axi_awid,
  input  logic [ADDR_W-1:0]     axi_awaddr,
  input  logic [LEN_W-1:0]      axi_awlen,
  input  logic [2:0]            axi_awsize,
  input  logic [1:0]            axi_awburst,
  input  logic [AXUSER_W-1:0]   axi_awuser,
  input  logic                  axi_wvalid,
  input  logic [DATA_WIDTH-1:0] axi_wdata,
  input  logic [STRB_W-1:0]     axi_wstrb,
  input  logic                  axi_wlast,
  input  logic [POISON_W-1:0]   axi_wuser,
  input  logic                  axi_bready,
  input  logic                  axi_arvalid,
  input  logic [ID_W-1:0]       axi_arid,
  input  logic [ADDR_W-1:0]     axi_araddr,
  input  logic [LEN_W-1:0]      axi_arlen,
  input  logic [2:0]            axi_arsize,
  input  logic [1:0]            axi_arburst,
  input  logic [AXUSER_W-1:0]   axi_aruser,
  input  logic                  axi_rready,

  // FABRIC
  input  logic                  fab_txreq_rd_credit,
  input  logic                  fab_txreq_wr_credit,
  input  logic                  fab_txrsp_credit,
  input  logic                  fab_txdat_credit,
  input  logic                  fab_rxreq_valid,
  input  mkc_fab_rxreq_t        fab_rxreq,
  input  logic                  fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t        fab_rxrsp,
  input  logic                  fab_rxdat_valid,
  input  mkc_fab_rdat_t         fab_rxdat,
  input  logic [DATA_WIDTH-1:0] fab_rxdat_data,
  input  logic [POISON_W-1:0]   fab_rxdat_poison,

  // APB
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NS = NUM_STREAMS;
  localparam int unsigned DOOM_W = 3;
  localparam logic [DOOM_W-1:0] DOOM_LATE = DOOM_W'(4);  // F+4, no commit from here on

  // ENVIRONMENT AND DUT
  logic                  axi_awready;
  logic                  axi_wready;
  logic                  axi_bvalid;
  logic [ID_W-1:0]       axi_bid;
  logic [1:0]            axi_bresp;
  logic                  axi_arready;
  logic                  axi_rvalid;
  logic [ID_W-1:0]       axi_rid;
  logic [DATA_WIDTH-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [POISON_W-1:0]   axi_ruser;
  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic [DATA_WIDTH-1:0] fab_txdat_data;
  logic [STRB_W-1:0]     fab_txdat_mask;
  logic [POISON_W-1:0]   fab_txdat_poison;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_credit;
  logic                  apb_pready;
  logic [31:0]           apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  mkc_top_env #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES),
    .MAX_LEN         (MAX_LEN)
  ) u_env (
    .*
  );

  // A cover run may leave reads out, since a trace without them is also a trace of the
  // full environment.
  always_comb begin
    if (!READS) begin
      assume (!axi_arvalid);
    end
  end

  // WRITE EVENTS
  // Age and stream come from the allocation of each write tag inside the top, and so do
  // the drop of an unsent write and the abort marks, which no port shows. Every other
  // event is taken at the ports.
  mkc_wr_alloc_t  wr_alloc;
  mkc_idx_event_t drop_retire;
  logic [NW-1:0]  abort_vec;
  mkc_fail_t      internal_fail [FAIL_PORTS];

  assign wr_alloc      = u_env.u_dut.fe_all_wr_alloc;
  assign drop_retire   = u_env.u_dut.wt_oe_drop_retire;
  assign abort_vec     = u_env.u_dut.oe_wt_abort_vec;
  assign internal_fail = u_env.u_dut.wt_cu_fail;

  logic [NW-1:0] alloc_onehot;
  logic [NW-1:0] ack_onehot;
  logic [NW-1:0] drop_onehot;
  logic [NW-1:0] data_onehot;
  logic [NW-1:0] completion_onehot;
  logic [NW-1:0] failing;
  logic          commit_strict;

  always_comb begin
    for (int unsigned w = 0; w < NW; w++) begin
      alloc_onehot[w]      = wr_alloc.valid & wr_alloc.has_tag & (wr_alloc.tag == IDX_W'(w));
      ack_onehot[w]        = fab_txrsp_valid & (fab_txrsp.tag == TAG_W'(w));
      drop_onehot[w]       = drop_retire.valid & (drop_retire.tag == IDX_W'(w));
      data_onehot[w]       = fab_txdat_valid & fab_txdat.last & (fab_txdat.tag == TAG_W'(w));
      completion_onehot[w] = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_COMPLETION)
                           & (fab_rxrsp.tag == TAG_W'(w));
    end
  end

  // WRITE TRACKER MODEL
  logic [NW-1:0] live_q;
  logic [NW-1:0] data_sent_q;        // last data flit out, no completion since
  logic [NW-1:0] failed_q;
  logic [NW-1:0] aborted_q;
  logic [NW-1:0] relaxed_q;
  mkc_stream_t   stream_q [NW];
  logic [NW-1:0] older_q [NW];       // bit k: write k was allocated earlier
  logic [NW-1:0] dead_before_q [NW]; // bit k: write k had failed or was aborted at allocation
  logic [NW-1:0] same_stream [NW];
  logic [NW-1:0] dead;

  // A failure is seen at the port in cycle F: an error completion of a write waiting for
  // its completion, or the last flit of a write with a buffer double-bit error, or the
  // timeout itself. The tracker's own failure event is ORed in as a fallback. A completion
  // in the cycle of the last data flit is taken, as the tracker takes it.
  always_comb begin
    failing = completion_onehot & (data_sent_q | data_onehot) & live_q
            & {NW{fab_rxrsp.status != FAB_OK}};
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      if (internal_fail[p].valid && (32'(internal_fail[p].tag) < NW)) begin
        failing[internal_fail[p].tag] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      for (int unsigned k = 0; k < NW; k++) begin
        same_stream[j][k] = (stream_q[j] == stream_q[k]);
      end
    end
  end

  assign dead = failed_q | aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      data_sent_q <= '0;
      failed_q    <= '0;
      aborted_q   <= '0;
    end else begin
      live_q      <= (live_q & ~ack_onehot & ~drop_onehot) | alloc_onehot;
      data_sent_q <= (data_sent_q | data_onehot) & ~completion_onehot & ~alloc_onehot;
      failed_q    <= (failed_q | failing) & ~alloc_onehot;
      aborted_q   <= (aborted_q | abort_vec) & ~alloc_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < NW; j++) begin
      if (alloc_onehot[j]) begin
        stream_q[j]      <= wr_alloc.stream;
        relaxed_q[j]     <= wr_alloc.relaxed;
        older_q[j]       <= live_q & ~ack_onehot & ~drop_onehot;
        for (int unsigned k = 0; k < NW; k++) begin
          dead_before_q[j][k] <= live_q[k] & ~ack_onehot[k] & ~drop_onehot[k]
                               & (dead[k] | failing[k])
                               & (stream_q[k] == wr_alloc.stream);
        end
      end else if (alloc_onehot != '0) begin
        older_q[j]       <= older_q[j] & ~alloc_onehot;
        dead_before_q[j] <= dead_before_q[j] & ~alloc_onehot;
      end
    end
  end

  // FAILURE CLOCK
  // Cycles since a failure that the write is younger than, saturating at F+4. With APB
  // idle no stream is re-enabled, so a failure counts against every later write of its
  // stream.
  logic [DOOM_W-1:0] doom_q [NW];
  logic [DOOM_W-1:0] stream_clock_q [NS];
  logic [NS-1:0]     stream_failing;

  function automatic logic [DOOM_W-1:0] tick(logic [DOOM_W-1:0] count, logic start);
    if (count != '0) begin
      return (count == DOOM_LATE) ? DOOM_LATE : count + 1'b1;
    end
    return DOOM_W'(start);
  endfunction

  always_comb begin
    stream_failing = '0;
    for (int unsigned k = 0; k < NW; k++) begin
      if (failing[k] && (32'(stream_q[k]) < NS)) begin
        stream_failing[stream_q[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NS; s++) begin
        stream_clock_q[s] <= '0;
      end
      for (int unsigned j = 0; j < NW; j++) begin
        doom_q[j] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NS; s++) begin
        stream_clock_q[s] <= tick(stream_clock_q[s], stream_failing[s]);
      end
      for (int unsigned j = 0; j < NW; j++) begin
        if (alloc_onehot[j]) begin
          doom_q[j] <= (32'(wr_alloc.stream) < NS) ?
              tick(stream_clock_q[wr_alloc.stream], stream_failing[wr_alloc.stream]) : '0;
        end else begin
          doom_q[j] <=
              tick(doom_q[j], |(failing & (older_q[j] | NW'(1) << j) & same_stream[j] & live_q));
        end
      end
    end
  end

  // PROPERTIES
  // Every acknowledge names a live write. A strict commit finds every older write of its
  // stream acknowledged, dropped, or dead before it was allocated, and no commit comes at
  // F+4 or later.
  assign commit_strict = fab_txrsp_valid & fab_txrsp.commit & (32'(fab_txrsp.tag) < NW)
                       & ~relaxed_q[fab_txrsp.tag];

  always_comb begin
    if (rst_n) begin
      if (fab_txrsp_valid) begin
        assert (32'(fab_txrsp.tag) < NW);
        assert (live_q[fab_txrsp.tag]);
      end
      if (commit_strict) begin
        assert ((older_q[fab_txrsp.tag] & same_stream[fab_txrsp.tag] & live_q
                 & ~dead_before_q[fab_txrsp.tag]) == '0);
      end
      if (fab_txrsp_valid && fab_txrsp.commit && (32'(fab_txrsp.tag) < NW)) begin
        assert (doom_q[fab_txrsp.tag] != DOOM_LATE);
      end
    end
  end

  // ACKNOWLEDGE BOUND
  // A write is ready from two cycles after its OK completion is at the port, once every
  // older write of its stream has been acknowledged at the port or is dead (a strict write
  // only). From then on it is acknowledged within 2*NW+1 cycles, counted over a run in
  // which its stream is not held and the response credit counter stays at 2 or more.
  localparam int unsigned WAIT_W = $clog2(2 * NW + 3);
  localparam int unsigned BOUND = 2 * NW + 1;

  logic [NW-1:0]     ok_seen_q;     // OK completion taken, one and two cycles back
  logic [NW-1:0]     ok_ready_q;
  logic [NW-1:0]     port_ready;
  logic [WAIT_W-1:0] port_wait_q [NW];
  logic [NW-1:0]     ok_completion;
  logic [NS-1:0]     hold;
  logic              credit_ok;

  assign ok_completion = completion_onehot & (data_sent_q | data_onehot) & live_q
                       & {NW{fab_rxrsp.status == FAB_OK}};
  assign hold          = u_env.u_dut.cu_oe_hold;
  assign credit_ok     = (u_env.u_dut.u_fabric_port.ack_credit_count >= CREDIT_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_seen_q  <= '0;
      ok_ready_q <= '0;
    end else begin
      ok_seen_q  <= (ok_seen_q | ok_completion) & ~alloc_onehot;
      ok_ready_q <= ok_seen_q & ~alloc_onehot;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      port_ready[j] = live_q[j] & ok_ready_q[j] & ~dead[j] & (doom_q[j] == '0)
                    & (relaxed_q[j] | ((older_q[j] & same_stream[j] & live_q & ~dead) == '0))
                    & (32'(stream_q[j]) < NS) & ~hold[stream_q[j]] & credit_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < NW; j++) begin
        port_wait_q[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NW; j++) begin
        if (port_ready[j] && !ack_onehot[j]) begin
          port_wait_q[j] <= (32'(port_wait_q[j]) > BOUND) ? port_wait_q[j] : port_wait_q[j] + 1'b1;
        end else begin
          port_wait_q[j] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned j = 0; j < NW; j++) begin
        assert (32'(port_wait_q[j]) <= BOUND);
      end
    end
  end

  // REACHABILITY
  logic [NW-1:0] strict_commit_after_older;
  logic          commit_near_failure;
  logic          second_failure;

  always_comb begin
    strict_commit_after_older = '0;
    commit_near_failure       = 1'b0;
    second_failure            = 1'b0;
    for (int unsigned j = 0; j < NW; j++) begin
      strict_commit_after_older[j] = commit_strict & (fab_txrsp.tag == TAG_W'(j))
                                   & ((older_q[j] & same_stream[j]) != '0);
      commit_near_failure |= fab_txrsp_valid & fab_txrsp.commit & (fab_txrsp.tag == TAG_W'(j))
                           & (doom_q[j] != '0);
      second_failure      |= failing[j] & ~failed_q[j]
                           & ((live_q & failed_q & same_stream[j] & ~(NW'(1) << j)) != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (fab_txrsp_valid && fab_txrsp.commit);
      cover (strict_commit_after_older != '0);
      cover (fab_txrsp_valid && !fab_txrsp.commit);
      cover (commit_near_failure);
      cover ((ack_onehot & port_ready) != '0);
      cover (second_failure);
    end
  end

endmodule
