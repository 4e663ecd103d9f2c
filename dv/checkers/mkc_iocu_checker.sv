// Port rules of the bridge: AXI and APB handshakes, reset behaviour and fabric credits.
module mkc_iocu_checker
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

endmodule

bind mkc_iocu mkc_iocu_checker #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS),
  .NUM_SLICES      (NUM_SLICES)
) u_mkc_iocu_checker (.*);
