// Handshake, credit and reset rules at every port of the home.
module mkc_home_port_checker
  import mkc_fabric_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64,
  localparam int unsigned ID_W             = HN_ID_W,
  localparam int unsigned LEN_W            = 8,
  localparam int unsigned PADDR_W          = 12
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     io_link_rst_n,
  input logic [SLICE_W-1:0]       slice_id,
  input logic                     io_rxreq_rd_valid,
  input mkc_fab_req_t             io_rxreq_rd,
  input logic                     io_rxreq_rd_credit,
  input logic                     io_rxreq_wr_valid,
  input mkc_fab_req_t             io_rxreq_wr,
  input logic                     io_rxreq_wr_credit,
  input logic                     io_rxrsp_valid,
  input mkc_fab_ack_t             io_rxrsp,
  input logic                     io_rxrsp_credit,
  input logic                     io_rxdat_valid,
  input mkc_fab_wdat_t            io_rxdat,
  input logic [DATA_WIDTH-1:0]    io_rxdat_data,
  input logic [STRB_W-1:0]        io_rxdat_mask,
  input logic [POISON_W-1:0]      io_rxdat_poison,
  input logic                     io_rxdat_credit,
  input logic                     io_txreq_valid,
  input mkc_fab_rxreq_t           io_txreq,
  input logic                     io_txreq_credit,
  input logic                     io_txrsp_valid,
  input mkc_fab_rxrsp_t           io_txrsp,
  input logic                     io_txrsp_credit,
  input logic                     io_txdat_valid,
  input mkc_fab_rdat_t            io_txdat,
  input logic [DATA_WIDTH-1:0]    io_txdat_data,
  input logic [POISON_W-1:0]      io_txdat_poison,
  input logic                     io_txdat_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid,
  input mkc_chi_req_t             cpu_rxreq [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid,
  input mkc_chi_rsp_t             cpu_rxrsp [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid,
  input mkc_chi_wdat_t            cpu_rxdat [NUM_CPU_PORTS],
  input logic [DATA_WIDTH-1:0]    cpu_rxdat_data [NUM_CPU_PORTS],
  input logic [POISON_W-1:0]      cpu_rxdat_poison [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid,
  input mkc_chi_rxreq_t           cpu_txreq [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid,
  input mkc_chi_rxrsp_t           cpu_txrsp [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid,
  input mkc_chi_rdat_t            cpu_txdat [NUM_CPU_PORTS],
  input logic [DATA_WIDTH-1:0]    cpu_txdat_data [NUM_CPU_PORTS],
  input logic [POISON_W-1:0]      cpu_txdat_poison [NUM_CPU_PORTS],
  input logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit,
  input logic                     mem_awvalid,
  input logic                     mem_awready,
  input logic [ID_W-1:0]          mem_awid,
  input logic [ADDR_W-1:0]        mem_awaddr,
  input logic [LEN_W-1:0]         mem_awlen,
  input logic [2:0]               mem_awsize,
  input logic [1:0]               mem_awburst,
  input logic                     mem_wvalid,
  input logic                     mem_wready,
  input logic [DATA_WIDTH-1:0]    mem_wdata,
  input logic [STRB_W-1:0]        mem_wstrb,
  input logic                     mem_wlast,
  input logic [POISON_W-1:0]      mem_wuser,
  input logic                     mem_bvalid,
  input logic                     mem_bready,
  input logic [ID_W-1:0]          mem_bid,
  input logic [1:0]               mem_bresp,
  input logic                     mem_arvalid,
  input logic                     mem_arready,
  input logic [ID_W-1:0]          mem_arid,
  input logic [ADDR_W-1:0]        mem_araddr,
  input logic [LEN_W-1:0]         mem_arlen,
  input logic [2:0]               mem_arsize,
  input logic [1:0]               mem_arburst,
  input logic                     mem_rvalid,
  input logic                     mem_rready,
  input logic [ID_W-1:0]          mem_rid,
  input logic [DATA_WIDTH-1:0]    mem_rdata,
  input logic [1:0]               mem_rresp,
  input logic                     mem_rlast,
  input logic [POISON_W-1:0]      mem_ruser,
  input logic                     apb_psel,
  input logic                     apb_penable,
  input logic                     apb_pwrite,
  input logic [PADDR_W-1:0]       apb_paddr,
  input logic [31:0]              apb_pwdata,
  input logic [3:0]               apb_pstrb,
  input logic [2:0]               apb_pprot,
  input logic                     apb_pready,
  input logic [31:0]              apb_prdata,
  input logic                     apb_pslverr,
  input logic                     irq,
  input logic                     irq_fatal
);

  localparam int RX_CREDITS = 8;  // the home's handout per rx channel
  localparam int TX_CREDIT_MAX = 255;  // the home's tx credit counters are 8 bits
  localparam int ROWS = LINE_BITS / DATA_WIDTH;
  localparam int FIRST_CREDIT_LIMIT = SF_SETS / 4 + 16;
  localparam int IO_CHANNELS = 4;  // read lane, write lane, response, data
  localparam int CPU_CHANNELS = 3;  // request, response, data

  // Cycle 1 after reset begins at the first rising edge that sees rst_n high.
  logic active;
  logic io_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) io_active <= 1'b0;
    else io_active <= io_link_rst_n;
  end

  // RESETS
  assert property (@(posedge clk)
    !rst_n |-> !io_txreq_valid && !io_txrsp_valid && !io_txdat_valid && !io_rxreq_rd_credit &&
               !io_rxreq_wr_credit && !io_rxrsp_credit && !io_rxdat_credit)
  else $error("an I/O port valid or credit output is high in reset");

  assert property (@(posedge clk)
    !rst_n |-> (cpu_txreq_valid == '0) && (cpu_txrsp_valid == '0) && (cpu_txdat_valid == '0) &&
               (cpu_rxreq_credit == '0) && (cpu_rxrsp_credit == '0) && (cpu_rxdat_credit == '0))
  else $error("a CPU port valid or credit output is high in reset");

  assert property (@(posedge clk)
    !rst_n |-> !mem_awvalid && !mem_wvalid && !mem_arvalid && !mem_rready && !mem_bready)
  else $error("a memory port valid or ready is high in reset");

  assert property (@(posedge clk) !rst_n |-> !apb_pready && !irq && !irq_fatal)
  else $error("PREADY, irq or irq_fatal high in reset");

  assert property (@(posedge clk)
    !io_link_rst_n |-> !io_txreq_valid && !io_txrsp_valid && !io_txdat_valid &&
                       !io_rxreq_rd_credit && !io_rxreq_wr_credit && !io_rxrsp_credit &&
                       !io_rxdat_credit)
  else $error("an I/O port valid or credit output is high in the link reset");

  assert property (@(posedge clk) disable iff (!active) apb_pready)
  else $error("PREADY low after reset");

  // First credits after the main reset, on every port whose link is up.
  int unsigned since_reset;
  logic        io_credit_seen;
  logic [NUM_CPU_PORTS-1:0] cpu_credit_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset     <= 0;
      io_credit_seen  <= 1'b0;
      cpu_credit_seen <= '0;
    end else begin
      if (since_reset <= FIRST_CREDIT_LIMIT) since_reset <= since_reset + 1;
      if (io_rxreq_rd_credit || !io_link_rst_n) io_credit_seen <= 1'b1;
      cpu_credit_seen <= cpu_credit_seen | cpu_rxreq_credit;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset > FIRST_CREDIT_LIMIT |-> io_credit_seen && (cpu_credit_seen == '1))
  else $error("a port has handed out no credit %0d cycles after reset", FIRST_CREDIT_LIMIT);

  // HOME TX CREDITS
  // The home spends a credit from the cycle after it was on the wire, and its I/O counters
  // start again from zero with every link reset.
  int io_tx_credits [3];
  logic [2:0] io_tx_valid;
  logic [2:0] io_tx_credit;

  assign io_tx_valid  = {io_txdat_valid, io_txrsp_valid, io_txreq_valid};
  assign io_tx_credit = {io_txdat_credit, io_txrsp_credit, io_txreq_credit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < 3; channel++) io_tx_credits[channel] <= 0;
    end else if (!io_link_rst_n) begin
      for (int channel = 0; channel < 3; channel++) io_tx_credits[channel] <= 0;
    end else begin
      for (int channel = 0; channel < 3; channel++) begin
        io_tx_credits[channel] <= io_tx_credits[channel] + int'(io_tx_credit[channel])
            - int'(io_tx_valid[channel]);
      end
    end
  end

  for (genvar channel = 0; channel < 3; channel++) begin : g_io_tx
    assert property (@(posedge clk) disable iff (!rst_n || !io_link_rst_n)
      io_tx_valid[channel] |-> io_tx_credits[channel] > 0)
    else $error("I/O tx channel %0d sends without a credit", channel);

    assume property (@(posedge clk) disable iff (!rst_n || !io_link_rst_n)
      io_tx_credits[channel] <= TX_CREDIT_MAX);
  end

  // HOME RX CREDITS
  // A sender holds what the home handed out less what it sent, never more than the home's
  // handout, and a resend spends a credit grant instead.
  // Tests that send resends with no credit grant on purpose turn the grant count off.
  bit   check_resends;
  int   io_rx_held [IO_CHANNELS];
  int   io_grants;
  logic [IO_CHANNELS-1:0] io_rx_spend;
  logic [IO_CHANNELS-1:0] io_rx_credit;
  logic [1:0] io_resends;

  assign io_rx_spend  = {io_rxdat_valid, io_rxrsp_valid,
                         io_rxreq_wr_valid && !io_rxreq_wr.reserved,
                         io_rxreq_rd_valid && !io_rxreq_rd.reserved};
  assign io_rx_credit = {io_rxdat_credit, io_rxrsp_credit, io_rxreq_wr_credit, io_rxreq_rd_credit};
  assign io_resends   = {io_rxreq_wr_valid && io_rxreq_wr.reserved,
                         io_rxreq_rd_valid && io_rxreq_rd.reserved};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < IO_CHANNELS; channel++) io_rx_held[channel] <= 0;
      io_grants <= 0;
    end else if (!io_link_rst_n) begin
      for (int channel = 0; channel < IO_CHANNELS; channel++) io_rx_held[channel] <= 0;
      io_grants <= 0;
    end else begin
      for (int channel = 0; channel < IO_CHANNELS; channel++) begin
        io_rx_held[channel] <= io_rx_held[channel] + int'(io_rx_credit[channel])
            - int'(io_rx_spend[channel]);
      end
      io_grants <= io_grants + int'(io_txreq_valid && (io_txreq.kind == FAB_CREDIT_GRANT))
          - int'(io_resends[0]) - int'(io_resends[1]);
    end
  end

  for (genvar channel = 0; channel < IO_CHANNELS; channel++) begin : g_io_rx
    assert property (@(posedge clk) disable iff (!rst_n || !io_link_rst_n)
      io_rx_held[channel] + int'(io_rx_credit[channel]) <= RX_CREDITS)
    else $error("I/O rx channel %0d: the bridge holds more than %0d credits", channel, RX_CREDITS);

    assume property (@(posedge clk) disable iff (!rst_n || !io_link_rst_n)
      io_rx_spend[channel] |-> io_rx_held[channel] > 0);
  end

  initial check_resends = !$test$plusargs("inject_resends");

  assume property (@(posedge clk) disable iff (!rst_n || !io_link_rst_n || !check_resends)
    io_resends != 2'b00 |-> io_grants >= int'(io_resends[0]) + int'(io_resends[1]));

  // CPU PORTS
  for (genvar port = 0; port < NUM_CPU_PORTS; port++) begin : g_cpu
    int   tx_credits [CPU_CHANNELS];
    int   rx_held [CPU_CHANNELS];
    int   grants;
    logic [CPU_CHANNELS-1:0] tx_valid;
    logic [CPU_CHANNELS-1:0] tx_credit;
    logic [CPU_CHANNELS-1:0] rx_spend;
    logic [CPU_CHANNELS-1:0] rx_credit;
    logic resend;

    assign tx_valid  = {cpu_txdat_valid[port], cpu_txrsp_valid[port], cpu_txreq_valid[port]};
    assign tx_credit = {cpu_txdat_credit[port], cpu_txrsp_credit[port], cpu_txreq_credit[port]};
    assign rx_spend  = {cpu_rxdat_valid[port], cpu_rxrsp_valid[port],
                        cpu_rxreq_valid[port] && !cpu_rxreq[port].reserved};
    assign rx_credit = {cpu_rxdat_credit[port], cpu_rxrsp_credit[port], cpu_rxreq_credit[port]};
    assign resend    = cpu_rxreq_valid[port] && cpu_rxreq[port].reserved;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int channel = 0; channel < CPU_CHANNELS; channel++) begin
          tx_credits[channel] <= 0;
          rx_held[channel]    <= 0;
        end
        grants <= 0;
      end else begin
        for (int channel = 0; channel < CPU_CHANNELS; channel++) begin
          tx_credits[channel] <= tx_credits[channel] + int'(tx_credit[channel])
              - int'(tx_valid[channel]);
          rx_held[channel] <= rx_held[channel] + int'(rx_credit[channel])
              - int'(rx_spend[channel]);
        end
        grants <= grants + int'(cpu_txreq_valid[port] &&
                                (cpu_txreq[port].kind == CHI_CREDIT_GRANT)) - int'(resend);
      end
    end

    for (genvar channel = 0; channel < CPU_CHANNELS; channel++) begin : g_channel
      assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[channel] |-> tx_credits[channel] > 0)
      else $error("CPU port %0d tx channel %0d sends without a credit", port, channel);

      assume property (@(posedge clk) disable iff (!rst_n) tx_credits[channel] <= TX_CREDIT_MAX);

      assert property (@(posedge clk) disable iff (!rst_n)
        rx_held[channel] + int'(rx_credit[channel]) <= RX_CREDITS)
      else
        $error(
            "CPU port %0d rx channel %0d: the agent holds more than %0d credits",
            port,
            channel,
            RX_CREDITS
        );

      assume property (@(posedge clk) disable iff (!rst_n)
        rx_spend[channel] |-> rx_held[channel] > 0);
    end

    assume property (@(posedge clk) disable iff (!rst_n || !check_resends) resend |-> grants > 0);

    // Fields of what the home sends
    assert property (@(posedge clk) disable iff (!rst_n)
      cpu_txreq_valid[port] |-> (cpu_txreq[port].slice == slice_id) &&
                                (int'(cpu_txreq[port].kind) <= int'(CHI_CREDIT_GRANT)))
    else $error("CPU port %0d request with a wrong slice or kind", port);

    assert property (@(posedge clk) disable iff (!rst_n)
      cpu_txreq_valid[port] && (cpu_txreq[port].kind inside {CHI_SNP_SHARED, CHI_SNP_UNIQUE,
                                                             CHI_SNP_ONCE}) |->
        tracker_in_range(
        cpu_txreq[port].id
    ))
    else $error("CPU port %0d snoop names no tracker", port);

    assert property (@(posedge clk) disable iff (!rst_n)
      cpu_txrsp_valid[port] |-> (cpu_txrsp[port].slice == slice_id) &&
                                (cpu_txrsp[port].status != 2'd3))
    else $error("CPU port %0d response with a wrong slice or status 3", port);

    assert property (@(posedge clk) disable iff (!rst_n)
      cpu_txdat_valid[port] |-> (cpu_txdat[port].slice == slice_id) &&
                                (cpu_txdat[port].status != 2'd3) &&
                                (int'(cpu_txdat[port].state) <= int'(CHI_STATE_UD)) &&
                                (int'(cpu_txdat[port].beat) < ROWS))
    else $error("CPU port %0d read flit with a wrong slice, status, state or beat", port);
  end

  // I/O message fields
  assert property (@(posedge clk) disable iff (!rst_n)
    io_txreq_valid |-> io_txreq.slice == slice_id)
  else $error("I/O request with a slice other than slice_id");

  assert property (@(posedge clk) disable iff (!rst_n)
    io_txrsp_valid |-> (io_txrsp.slice == slice_id) && (io_txrsp.status != 2'd3))
  else $error("I/O response with a wrong slice or status 3");

  assert property (@(posedge clk) disable iff (!rst_n)
    io_txdat_valid |-> (io_txdat.status != 2'd3) && (int'(io_txdat.beat) < ROWS))
  else $error("I/O read flit with status 3 or a beat beyond the line");

  function automatic logic tracker_in_range(logic [ID_W-1:0] id);
    int kind  = int'(id[ID_W-1:7]);
    int index = int'(id[6:0]);
    case (kind)
      0:       return index < int'(HOME_TRACKERS);
      1:       return index < int'(IO_WRITE_TRACKERS);
      2:       return index < int'(EVICT_TRACKERS);
      default: return 1'b0;
    endcase
  endfunction

  // AXI HANDSHAKES
  // Valid stays high and the payload holds until ready, on every channel.
  assert property (@(posedge clk) disable iff (!active)
    mem_awvalid && !mem_awready |=> mem_awvalid &&
      $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst}
  ))
  else $error("AW changed before AWREADY");

  assert property (@(posedge clk) disable iff (!active)
    mem_wvalid && !mem_wready |=> mem_wvalid &&
      $stable(
      {mem_wdata, mem_wstrb, mem_wlast, mem_wuser}
  ))
  else $error("W changed before WREADY");

  assert property (@(posedge clk) disable iff (!active)
    mem_arvalid && !mem_arready |=> mem_arvalid &&
      $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst}
  ))
  else $error("AR changed before ARREADY");

  assume property (@(posedge clk) disable iff (!active)
    mem_bvalid && !mem_bready |=> mem_bvalid && $stable(
      {mem_bid, mem_bresp}
  ));

  assume property (@(posedge clk) disable iff (!active)
    mem_rvalid && !mem_rready |=> mem_rvalid &&
      $stable(
      {mem_rid, mem_rdata, mem_rresp, mem_rlast, mem_ruser}
  ));

  // One line per burst
  assert property (@(posedge clk) disable iff (!active)
    mem_awvalid |-> (mem_awaddr[OFFSET_W-1:0] == '0) && (int'(mem_awlen) == ROWS - 1) &&
                    (mem_awsize == 3'($clog2(
      STRB_W
  ))) && (mem_awburst == 2'd1) && tracker_in_range(
      mem_awid
  ))
  else $error("AW is not one line burst of a tracker");

  assert property (@(posedge clk) disable iff (!active)
    mem_arvalid |-> (mem_araddr[OFFSET_W-1:0] == '0) && (int'(mem_arlen) == ROWS - 1) &&
                    (mem_arsize == 3'($clog2(
      STRB_W
  ))) && (mem_arburst == 2'd1) && tracker_in_range(
      mem_arid
  ))
  else $error("AR is not one line burst of a tracker");

  // BURSTS AND RESPONSES
  // W beats follow their AW, with WLAST on the last row. Each burst gets one response, and a
  // line has at most one burst outstanding. The next burst of a line must come in a later
  // cycle than the response that ends the previous one.
  // Tests that put unexpected memory responses on the port on purpose turn these checks off.
  bit     check_memory;
  int     w_beat;
  int     w_ids [$];
  longint write_lines [int][$];   // by ID, W complete and B not yet taken
  longint read_lines [int][$];
  bit     line_open [longint];

  initial check_memory = !$test$plusargs("inject_faults");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= 0;
      w_ids.delete();
      write_lines.delete();
      read_lines.delete();
      line_open.delete();
    end else begin
      if (mem_awvalid && mem_awready) begin
        automatic longint line = longint'(mem_awaddr >> OFFSET_W);
        assert (!line_open.exists(line))
        else $error("AW for line 0x%0h while a burst of that line is outstanding", line);
        line_open[line] = 1'b1;
        w_ids.push_back(int'(mem_awid));
        write_lines[int'(mem_awid)].push_back(line);
      end
      if (mem_arvalid && mem_arready) begin
        automatic longint line = longint'(mem_araddr >> OFFSET_W);
        assert (!line_open.exists(line))
        else $error("AR for line 0x%0h while a burst of that line is outstanding", line);
        line_open[line] = 1'b1;
        read_lines[int'(mem_arid)].push_back(line);
      end
      if (mem_wvalid && mem_wready) begin
        assert (w_ids.size() > 0)
        else $error("W beat ahead of its AW");
        assert (mem_wlast == (w_beat == ROWS - 1))
        else $error("WLAST %0d on beat %0d", mem_wlast, w_beat);
        if (w_beat == ROWS - 1) begin
          if (w_ids.size() > 0) void'(w_ids.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (mem_bvalid && mem_bready) begin
        automatic int id = int'(mem_bid);
        assert (!check_memory || write_lines.exists(id) && write_lines[id].size() > 0)
        else $error("B for ID 0x%0h with no write outstanding", id);
        if (write_lines.exists(id) && write_lines[id].size() > 0) begin
          line_open.delete(write_lines[id].pop_front());
        end
      end
      if (mem_rvalid && mem_rready && mem_rlast) begin
        automatic int id = int'(mem_rid);
        assert (!check_memory || read_lines.exists(id) && read_lines[id].size() > 0)
        else $error("R burst for ID 0x%0h with no read outstanding", id);
        if (read_lines.exists(id) && read_lines[id].size() > 0) begin
          line_open.delete(read_lines[id].pop_front());
        end
      end
    end
  end

endmodule

bind mkc_home mkc_home_port_checker #(
  .DATA_WIDTH        (DATA_WIDTH),
  .NUM_CPU_PORTS     (NUM_CPU_PORTS),
  .HOME_TRACKERS     (HOME_TRACKERS),
  .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
  .IO_WRITE_TAGS     (IO_WRITE_TAGS),
  .EVICT_TRACKERS    (EVICT_TRACKERS),
  .SF_SETS           (SF_SETS),
  .SF_WAYS           (SF_WAYS),
  .NUM_SLICES        (NUM_SLICES)
) u_mkc_home_port_checker (.*);
