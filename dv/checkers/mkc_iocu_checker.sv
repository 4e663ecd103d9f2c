// Port rules of the bridge: AXI and APB handshakes, reset behaviour and fabric credits.
module mkc_iocu_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  axi_awvalid,
  input logic                  axi_awready,
  input logic [ID_W-1:0]       axi_awid,
  input logic [ADDR_W-1:0]     axi_awaddr,
  input logic [LEN_W-1:0]      axi_awlen,
  input logic [2:0]            axi_awsize,
  input logic [1:0]            axi_awburst,
  input logic [AXUSER_W-1:0]   axi_awuser,
  input logic                  axi_wvalid,
  input logic                  axi_wready,
  input logic [DATA_WIDTH-1:0] axi_wdata,
  input logic [STRB_W-1:0]     axi_wstrb,
  input logic                  axi_wlast,
  input logic [POISON_W-1:0]   axi_wuser,
  input logic                  axi_bvalid,
  input logic                  axi_bready,
  input logic [ID_W-1:0]       axi_bid,
  input logic [1:0]            axi_bresp,
  input logic                  axi_arvalid,
  input logic                  axi_arready,
  input logic [ID_W-1:0]       axi_arid,
  input logic [ADDR_W-1:0]     axi_araddr,
  input logic [LEN_W-1:0]      axi_arlen,
  input logic [2:0]            axi_arsize,
  input logic [1:0]            axi_arburst,
  input logic [AXUSER_W-1:0]   axi_aruser,
  input logic                  axi_rvalid,
  input logic                  axi_rready,
  input logic [ID_W-1:0]       axi_rid,
  input logic [DATA_WIDTH-1:0] axi_rdata,
  input logic [1:0]            axi_rresp,
  input logic                  axi_rlast,
  input logic [POISON_W-1:0]   axi_ruser,
  input logic                  fab_txreq_rd_valid,
  input mkc_fab_req_t          fab_txreq_rd,
  input logic                  fab_txreq_rd_credit,
  input logic                  fab_txreq_wr_valid,
  input mkc_fab_req_t          fab_txreq_wr,
  input logic                  fab_txreq_wr_credit,
  input logic                  fab_txrsp_valid,
  input mkc_fab_ack_t          fab_txrsp,
  input logic                  fab_txrsp_credit,
  input logic                  fab_txdat_valid,
  input mkc_fab_wdat_t         fab_txdat,
  input logic [DATA_WIDTH-1:0] fab_txdat_data,
  input logic [STRB_W-1:0]     fab_txdat_mask,
  input logic [POISON_W-1:0]   fab_txdat_poison,
  input logic                  fab_txdat_credit,
  input logic                  fab_rxreq_valid,
  input mkc_fab_rxreq_t        fab_rxreq,
  input logic                  fab_rxreq_credit,
  input logic                  fab_rxrsp_valid,
  input mkc_fab_rxrsp_t        fab_rxrsp,
  input logic                  fab_rxrsp_credit,
  input logic                  fab_rxdat_valid,
  input mkc_fab_rdat_t         fab_rxdat,
  input logic [DATA_WIDTH-1:0] fab_rxdat_data,
  input logic [POISON_W-1:0]   fab_rxdat_poison,
  input logic                  fab_rxdat_credit,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [31:0]           apb_pwdata,
  input logic [3:0]            apb_pstrb,
  input logic [2:0]            apb_pprot,
  input logic                  apb_pready,
  input logic [31:0]           apb_prdata,
  input logic                  apb_pslverr,
  input logic                  irq
);

  localparam int unsigned COUNT_W = 32;

  // Cycle 1 after reset begins at the first rising edge that sees rst_n high.
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // AXI HANDSHAKES
  // Valid stays high and the payload holds until ready, on every channel.
  assert property (@(posedge clk) disable iff (!active)
    axi_awvalid && !axi_awready |=> axi_awvalid &&
      $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awuser}
  ))
  else $error("AW changed before AWREADY");

  assert property (@(posedge clk) disable iff (!active)
    axi_wvalid && !axi_wready |=> axi_wvalid &&
      $stable(
      {axi_wdata, axi_wstrb, axi_wlast, axi_wuser}
  ))
  else $error("W changed before WREADY");

  assert property (@(posedge clk) disable iff (!active)
    axi_arvalid && !axi_arready |=> axi_arvalid &&
      $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_aruser}
  ))
  else $error("AR changed before ARREADY");

  assert property (@(posedge clk) disable iff (!active)
    axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ))
  else $error("B changed before BREADY");

  assert property (@(posedge clk) disable iff (!active)
    axi_rvalid && !axi_rready |=> axi_rvalid &&
      $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_ruser}
  ))
  else $error("R changed before RREADY");

  assert property (@(posedge clk) disable iff (!active)
    axi_bvalid |-> axi_bresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
  else $error("BRESP other than OKAY or SLVERR");

  assert property (@(posedge clk) disable iff (!active)
    axi_rvalid |-> axi_rresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
  else $error("RRESP other than OKAY or SLVERR");

  // APB
  assert property (@(posedge clk) disable iff (!active) apb_pready)
  else $error("PREADY low after reset");

  assert property (@(posedge clk) disable iff (!active)
    apb_psel && !apb_penable |=> apb_psel && apb_penable &&
      $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb}
  ))
  else $error("APB access phase does not follow its setup phase");

  // RESET
  assert property (@(posedge clk)
    !rst_n |-> !axi_awready && !axi_wready && !axi_arready && !apb_pready)
  else $error("a ready is high in reset");

  assert property (@(posedge clk) !rst_n |-> !axi_bvalid && !axi_rvalid && !irq)
  else $error("BVALID, RVALID or irq high in reset");

  assert property (@(posedge clk)
    !rst_n |-> !fab_txreq_rd_valid && !fab_txreq_wr_valid && !fab_txrsp_valid && !fab_txdat_valid &&
               !fab_rxreq_credit && !fab_rxrsp_credit && !fab_rxdat_credit)
  else $error("a fabric output is high in reset");

  // WLAST AGAINST AWLEN
  // W beats may lead their AW, so burst lengths are paired up in order from both sides.
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats <= 0;
    end else begin
      if (axi_awvalid && axi_awready) aw_lengths.push_back(int'(axi_awlen) + 1);
      if (axi_wvalid && axi_wready) begin
        if (axi_wlast) begin
          w_lengths.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        assert (aw_lengths[0] == w_lengths[0])
        else
          $error(
              "WLAST after %0d beats of a burst with AWLEN+1 = %0d", w_lengths[0], aw_lengths[0]
          );
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      assert (w_beats < 256)
      else $error("W burst longer than 256 beats");
    end
  end

  // RESPONSES AFTER THEIR REQUESTS
  logic [COUNT_W-1:0] wlast_count;
  logic [COUNT_W-1:0] b_count;
  logic [COUNT_W-1:0] ar_count;
  logic [COUNT_W-1:0] rlast_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlast_count <= '0;
      b_count     <= '0;
      ar_count    <= '0;
      rlast_count <= '0;
    end else begin
      if (axi_wvalid && axi_wready && axi_wlast) wlast_count <= wlast_count + 1'b1;
      if (axi_bvalid && axi_bready) b_count <= b_count + 1'b1;
      if (axi_arvalid && axi_arready) ar_count <= ar_count + 1'b1;
      if (axi_rvalid && axi_rready && axi_rlast) rlast_count <= rlast_count + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!active) axi_bvalid |-> b_count < wlast_count)
  else $error("B valid before the cycle after a WLAST handshake it could answer");

  assert property (@(posedge clk) disable iff (!active) axi_rvalid |-> rlast_count < ar_count)
  else $error("R valid before the cycle after an AR handshake it could answer");

  // FABRIC CREDITS, BRIDGE TO HOME
  // A credit returned in a cycle may be spent in that cycle. Resends spend the reserved credit of
  // their slice, which a credit grant from that slice has handed over.
  logic [COUNT_W-1:0] rd_lane_credits;
  logic [COUNT_W-1:0] wr_lane_credits;
  logic [COUNT_W-1:0] rsp_credits;
  logic [COUNT_W-1:0] dat_credits;
  logic [COUNT_W-1:0] reserved_credits [MAX_SLICES];
  logic               rd_new;
  logic               wr_new;
  logic [1:0]         resends [MAX_SLICES];

  assign rd_new = fab_txreq_rd_valid && !fab_txreq_rd.reserved;
  assign wr_new = fab_txreq_wr_valid && !fab_txreq_wr.reserved;

  always_comb begin
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      resends[slice] = 2'(fab_txreq_rd_valid && fab_txreq_rd.reserved && int'(fab_txreq_rd.slice) == slice) +
                       2'(fab_txreq_wr_valid && fab_txreq_wr.reserved && int'(fab_txreq_wr.slice) == slice);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lane_credits <= '0;
      wr_lane_credits <= '0;
      rsp_credits     <= '0;
      dat_credits     <= '0;
      for (int slice = 0; slice < MAX_SLICES; slice++) reserved_credits[slice] <= '0;
    end else begin
      rd_lane_credits <= rd_lane_credits + COUNT_W'(fab_txreq_rd_credit) - COUNT_W'(rd_new);
      wr_lane_credits <= wr_lane_credits + COUNT_W'(fab_txreq_wr_credit) - COUNT_W'(wr_new);
      rsp_credits     <= rsp_credits + COUNT_W'(fab_txrsp_credit) - COUNT_W'(fab_txrsp_valid);
      dat_credits     <= dat_credits + COUNT_W'(fab_txdat_credit) - COUNT_W'(fab_txdat_valid);
      for (int slice = 0; slice < MAX_SLICES; slice++) begin
        reserved_credits[slice] <= reserved_credits[slice] - COUNT_W'(resends[slice]) +
          COUNT_W'(fab_rxreq_valid && fab_rxreq.kind == FAB_CREDIT_GRANT && int'(fab_rxreq.slice) == slice);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active)
    rd_new |-> rd_lane_credits + COUNT_W'(fab_txreq_rd_credit) > 0)
  else $error("read lane request without a credit");

  assert property (@(posedge clk) disable iff (!active)
    wr_new |-> wr_lane_credits + COUNT_W'(fab_txreq_wr_credit) > 0)
  else $error("write lane request without a credit");

  assert property (@(posedge clk) disable iff (!active)
    fab_txrsp_valid |-> rsp_credits + COUNT_W'(fab_txrsp_credit) > 0)
  else $error("acknowledge without a response credit");

  assert property (@(posedge clk) disable iff (!active)
    fab_txdat_valid |-> dat_credits + COUNT_W'(fab_txdat_credit) > 0)
  else $error("data flit without a data credit");

  for (genvar slice = 0; slice < MAX_SLICES; slice++) begin : g_reserved
    assert property (@(posedge clk) disable iff (!active)
      resends[slice] != 0 |-> reserved_credits[slice] >= COUNT_W'(resends[slice]))
    else $error("resend to slice %0d without a credit grant", slice);
  end

  // FABRIC CREDITS, HOME TO BRIDGE
  // The bridge hands out RX_CREDITS from cycle 1 and owes back each message from two cycles
  // after it arrived; while it owes anything its credit wire must be high.
  logic [COUNT_W-1:0] rx_returned [3];
  logic [COUNT_W-1:0] rx_received [3];
  logic [COUNT_W-1:0] rx_received_1 [3];
  logic [2:0]         rx_valid;
  logic [2:0]         rx_credit;

  assign rx_valid  = {fab_rxdat_valid, fab_rxrsp_valid, fab_rxreq_valid};
  assign rx_credit = {fab_rxdat_credit, fab_rxrsp_credit, fab_rxreq_credit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < 3; channel++) begin
        rx_returned[channel]   <= '0;
        rx_received[channel]   <= '0;
        rx_received_1[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < 3; channel++) begin
        rx_returned[channel]   <= rx_returned[channel] + COUNT_W'(rx_credit[channel]);
        rx_received[channel]   <= rx_received[channel] + COUNT_W'(rx_valid[channel]);
        rx_received_1[channel] <= rx_received[channel];
      end
    end
  end

  for (genvar channel = 0; channel < 3; channel++) begin : g_rx_credit
    assert property (@(posedge clk) disable iff (!active)
      rx_returned[channel] + COUNT_W'(rx_credit[channel]) <=
        COUNT_W'(RX_CREDITS) + rx_received[channel] + COUNT_W'(rx_valid[channel]))
    else $error("RX channel %0d: more credits returned than handed out and consumed", channel);

    assert property (@(posedge clk) disable iff (!active)
      rx_returned[channel] < COUNT_W'(RX_CREDITS) + rx_received_1[channel] |-> rx_credit[channel])
    else $error("RX channel %0d: a credit is owed but the credit wire is low", channel);
  end

  // COVER POINTS
  logic aw_handshake;
  logic ar_handshake;
  logic r_handshake;

  assign aw_handshake = axi_awvalid && axi_awready;
  assign ar_handshake = axi_arvalid && axi_arready;
  assign r_handshake  = axi_rvalid && axi_rready;

  // Burst types
  cover_aw_burst_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_handshake && (axi_awburst == AXI_BURST_FIXED));
  cover_aw_burst_incr :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_handshake && (axi_awburst == AXI_BURST_INCR));
  cover_aw_burst_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_handshake && (axi_awburst == AXI_BURST_WRAP));
  cover_ar_burst_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_handshake && (axi_arburst == AXI_BURST_FIXED));
  cover_ar_burst_incr :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_handshake && (axi_arburst == AXI_BURST_INCR));
  cover_ar_burst_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_handshake && (axi_arburst == AXI_BURST_WRAP));

  // Narrow sizes, per data width
  if (DATA_WIDTH == 256) begin : g_narrow_256
    cover_aw_narrow_1byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd0));
    cover_aw_narrow_2byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd1));
    cover_aw_narrow_4byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd2));
    cover_aw_narrow_8byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd3));
    cover_aw_narrow_16byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd4));
    cover_ar_narrow_1byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd0));
    cover_ar_narrow_2byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd1));
    cover_ar_narrow_4byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd2));
    cover_ar_narrow_8byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd3));
    cover_ar_narrow_16byte_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd4));
  end

  if (DATA_WIDTH == 512) begin : g_narrow_512
    cover_aw_narrow_1byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd0));
    cover_aw_narrow_2byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd1));
    cover_aw_narrow_4byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd2));
    cover_aw_narrow_8byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd3));
    cover_aw_narrow_16byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd4));
    cover_aw_narrow_32byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && (axi_awsize == 3'd5));
    cover_ar_narrow_1byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd0));
    cover_ar_narrow_2byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd1));
    cover_ar_narrow_4byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd2));
    cover_ar_narrow_8byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd3));
    cover_ar_narrow_16byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd4));
    cover_ar_narrow_32byte_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) ar_handshake && (axi_arsize == 3'd5));
  end

  // Wrap inside one line and INCR across 4 KB
  function automatic logic wrap_in_line(logic [1:0] burst, logic [ADDR_W-1:0] addr,
                                        logic [LEN_W-1:0] len, logic [2:0] size);
    logic [ADDR_W-1:0] container;
    container = ADDR_W'(int'(len) + 1) << size;
    return (burst == AXI_BURST_WRAP) && (container <= ADDR_W'(LINE_BYTES))
           && ((addr & (container - 1'b1)) != '0);
  endfunction

  function automatic logic incr_cross_4k(logic [1:0] burst, logic [ADDR_W-1:0] addr,
                                         logic [LEN_W-1:0] len, logic [2:0] size);
    logic [ADDR_W-1:0] first;
    logic [ADDR_W-1:0] last;
    first = (addr >> size) << size;
    last  = first + (ADDR_W'(int'(len) + 1) << size) - 1'b1;
    return (burst == AXI_BURST_INCR) && (first[ADDR_W-1:12] != last[ADDR_W-1:12]);
  endfunction

  logic wrap_in_line_now;
  logic incr_cross_4k_now;

  assign wrap_in_line_now =
      (aw_handshake && wrap_in_line(axi_awburst, axi_awaddr, axi_awlen, axi_awsize))
      || (ar_handshake && wrap_in_line(axi_arburst, axi_araddr, axi_arlen, axi_arsize));
  assign incr_cross_4k_now =
      (aw_handshake && incr_cross_4k(axi_awburst, axi_awaddr, axi_awlen, axi_awsize))
      || (ar_handshake && incr_cross_4k(axi_arburst, axi_araddr, axi_arlen, axi_arsize));

  if (DATA_WIDTH == 256) begin : g_wrap_256
    cover_wrap_in_line_w256 :
    cover property (@(posedge clk) disable iff (!rst_n) wrap_in_line_now);
  end

  if (DATA_WIDTH == 512) begin : g_wrap_512
    cover_wrap_in_line_w512 :
    cover property (@(posedge clk) disable iff (!rst_n) wrap_in_line_now);
  end

  cover_incr_cross_4k :
  cover property (@(posedge clk) disable iff (!rst_n) incr_cross_4k_now);
  cover_aw_ar_one_line_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_handshake && ar_handshake && (axi_awaddr[ADDR_W-1:6] == axi_araddr[ADDR_W-1:6]));

  // R interleave under backpressure
  // An R beat of another ID while the previous beat's burst is still open, with RREADY low
  // at least once since that beat.
  logic [ID_W-1:0] r_last_id_q;
  logic            r_open_q;
  logic            r_stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_last_id_q <= '0;
      r_open_q    <= 1'b0;
      r_stalled_q <= 1'b0;
    end else if (r_handshake) begin
      r_last_id_q <= axi_rid;
      r_open_q    <= !axi_rlast;
      r_stalled_q <= 1'b0;
    end else if (axi_rvalid) begin
      r_stalled_q <= 1'b1;
    end
  end

  cover_r_interleave_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_handshake && r_open_q && r_stalled_q && (axi_rid != r_last_id_q));

  // Fabric opcodes and statuses
  cover_opcode_read_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_txreq_rd_valid && (fab_txreq_rd.opcode == FAB_RD_SNAPSHOT));
  cover_opcode_read_nosnoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_txreq_rd_valid && (fab_txreq_rd.opcode == FAB_RD_NOSNOOP));
  cover_opcode_write_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_txreq_wr_valid && (fab_txreq_wr.opcode == FAB_WR_FULL));
  cover_opcode_write_partial :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_txreq_wr_valid && (fab_txreq_wr.opcode == FAB_WR_PARTIAL));
  cover_opcode_write_nosnoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_txreq_wr_valid && (fab_txreq_wr.opcode == FAB_WR_NOSNOOP));

  logic completion_in;

  assign completion_in = fab_rxrsp_valid && (fab_rxrsp.kind == FAB_COMPLETION);

  cover_completion_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    completion_in && (fab_rxrsp.status == FAB_OK));
  cover_completion_data_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    completion_in && (fab_rxrsp.status == FAB_DATA_ERR));
  cover_completion_nondata_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    completion_in && (fab_rxrsp.status == FAB_NONDATA_ERR));
  cover_read_flit_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_rxdat_valid && (fab_rxdat.status == FAB_OK));
  cover_read_flit_data_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_rxdat_valid && (fab_rxdat.status == FAB_DATA_ERR));
  cover_read_flit_nondata_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    fab_rxdat_valid && (fab_rxdat.status == FAB_NONDATA_ERR));

  // Reset with work at the home
  // Lines blocked at the home are write completions not yet acknowledged, and reserved credits
  // are retries not yet resent.
  logic [COUNT_W-1:0] home_blocked;
  logic [COUNT_W-1:0] home_reserved;
  logic               home_holds_both_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_blocked  <= '0;
      home_reserved <= '0;
    end else begin
      home_blocked  <= home_blocked - COUNT_W'(fab_txrsp_valid)
                     + COUNT_W'(completion_in && (int'(fab_rxrsp.tag) < NUM_WR_TRACKERS));
      home_reserved <= home_reserved + COUNT_W'(fab_rxrsp_valid && (fab_rxrsp.kind == FAB_RETRY))
                     - COUNT_W'(fab_txreq_rd_valid && fab_txreq_rd.reserved)
                     - COUNT_W'(fab_txreq_wr_valid && fab_txreq_wr.reserved);
    end
  end

  // This flag has no reset, so it still holds the last cycle before a reset while rst_n is
  // low. The cover is sampled in reset and has no disable clause for that reason.
  initial home_holds_both_q = 1'b0;

  always @(posedge clk) begin
    home_holds_both_q <= rst_n && (home_blocked != '0) && (home_reserved != '0);
  end

  cover_reset_with_home_state :
  cover property (@(posedge clk) !rst_n && home_holds_both_q);

endmodule

bind mkc_iocu mkc_iocu_checker #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS),
  .NUM_SLICES      (NUM_SLICES)
) u_mkc_iocu_checker (.*);
