// Bridge testbench with AXI and APB masters, a sliced home and the reference model.
`timescale 1ns / 1ps

module tb_iocu
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_tb_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8
);
  localparam int unsigned STRB_W = DATA_WIDTH / 8;
  localparam int unsigned POISON_W = DATA_WIDTH / 64;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // CLOCK AND RESET
  logic clk   = 1'b0;
  logic rst_n = 1'b1;

  always #1.5 clk = ~clk;

  initial #0.5 rst_n = 1'b0;

  // PORTS
  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [ID_W-1:0]       axi_awid;
  logic [ADDR_W-1:0]     axi_awaddr;
  logic [LEN_W-1:0]      axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic [AXUSER_W-1:0]   axi_awuser;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [DATA_WIDTH-1:0] axi_wdata;
  logic [STRB_W-1:0]     axi_wstrb;
  logic                  axi_wlast;
  logic [POISON_W-1:0]   axi_wuser;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [ID_W-1:0]       axi_bid;
  logic [1:0]            axi_bresp;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [ID_W-1:0]       axi_arid;
  logic [ADDR_W-1:0]     axi_araddr;
  logic [LEN_W-1:0]      axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [AXUSER_W-1:0]   axi_aruser;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [ID_W-1:0]       axi_rid;
  logic [DATA_WIDTH-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [POISON_W-1:0]   axi_ruser;

  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_rd_credit;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txreq_wr_credit;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txrsp_credit;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic [DATA_WIDTH-1:0] fab_txdat_data;
  logic [STRB_W-1:0]     fab_txdat_mask;
  logic [POISON_W-1:0]   fab_txdat_poison;
  logic                  fab_txdat_credit;
  logic                  fab_rxreq_valid;
  mkc_fab_rxreq_t        fab_rxreq;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_valid;
  mkc_fab_rxrsp_t        fab_rxrsp;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_valid;
  mkc_fab_rdat_t         fab_rxdat;
  logic [DATA_WIDTH-1:0] fab_rxdat_data;
  logic [POISON_W-1:0]   fab_rxdat_poison;
  logic                  fab_rxdat_credit;

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0]           apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic                  apb_pready;
  logic [31:0]           apb_prdata;
  logic                  apb_pslverr;
  logic                  irq;

  mkc_iocu #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .axi_awvalid         (axi_awvalid),
    .axi_awready         (axi_awready),
    .axi_awid            (axi_awid),
    .axi_awaddr          (axi_awaddr),
    .axi_awlen           (axi_awlen),
    .axi_awsize          (axi_awsize),
    .axi_awburst         (axi_awburst),
    .axi_awuser          (axi_awuser),
    .axi_wvalid          (axi_wvalid),
    .axi_wready          (axi_wready),
    .axi_wdata           (axi_wdata),
    .axi_wstrb           (axi_wstrb),
    .axi_wlast           (axi_wlast),
    .axi_wuser           (axi_wuser),
    .axi_bvalid          (axi_bvalid),
    .axi_bready          (axi_bready),
    .axi_bid             (axi_bid),
    .axi_bresp           (axi_bresp),
    .axi_arvalid         (axi_arvalid),
    .axi_arready         (axi_arready),
    .axi_arid            (axi_arid),
    .axi_araddr          (axi_araddr),
    .axi_arlen           (axi_arlen),
    .axi_arsize          (axi_arsize),
    .axi_arburst         (axi_arburst),
    .axi_aruser          (axi_aruser),
    .axi_rvalid          (axi_rvalid),
    .axi_rready          (axi_rready),
    .axi_rid             (axi_rid),
    .axi_rdata           (axi_rdata),
    .axi_rresp           (axi_rresp),
    .axi_rlast           (axi_rlast),
    .axi_ruser           (axi_ruser),
    .fab_txreq_rd_valid  (fab_txreq_rd_valid),
    .fab_txreq_rd        (fab_txreq_rd),
    .fab_txreq_rd_credit (fab_txreq_rd_credit),
    .fab_txreq_wr_valid  (fab_txreq_wr_valid),
    .fab_txreq_wr        (fab_txreq_wr),
    .fab_txreq_wr_credit (fab_txreq_wr_credit),
    .fab_txrsp_valid     (fab_txrsp_valid),
    .fab_txrsp           (fab_txrsp),
    .fab_txrsp_credit    (fab_txrsp_credit),
    .fab_txdat_valid     (fab_txdat_valid),
    .fab_txdat           (fab_txdat),
    .fab_txdat_data      (fab_txdat_data),
    .fab_txdat_mask      (fab_txdat_mask),
    .fab_txdat_poison    (fab_txdat_poison),
    .fab_txdat_credit    (fab_txdat_credit),
    .fab_rxreq_valid     (fab_rxreq_valid),
    .fab_rxreq           (fab_rxreq),
    .fab_rxreq_credit    (fab_rxreq_credit),
    .fab_rxrsp_valid     (fab_rxrsp_valid),
    .fab_rxrsp           (fab_rxrsp),
    .fab_rxrsp_credit    (fab_rxrsp_credit),
    .fab_rxdat_valid     (fab_rxdat_valid),
    .fab_rxdat           (fab_rxdat),
    .fab_rxdat_data      (fab_rxdat_data),
    .fab_rxdat_poison    (fab_rxdat_poison),
    .fab_rxdat_credit    (fab_rxdat_credit),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pprot           (apb_pprot),
    .apb_pready          (apb_pready),
    .apb_prdata          (apb_prdata),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq)
  );

  // MODELS
  mkc_tb_config    cfg;
  mkc_tb_memory    memory;
  mkc_tb_ref_model ref_model;
  mkc_tb_home      home;
  mkc_tb_observer  observer;
  mkc_tb_traffic   traffic;

  // ENGINE STATE
  longint          edge_count;          // cycles since time zero, read before the edge updates it
  longint          cycle;
  longint          last_progress;
  longint          reset_release_cycle = -1;
  bit              reset_handled;
  bit              release_request;
  bit              engine_on;
  mkc_tb_burst     aw_current;
  mkc_tb_burst     ar_current;
  mkc_tb_burst     w_list[$];
  int              w_beat_index;
  bit              w_driving;
  bit              test_done;
  bit              apb_polling;         // background register polls are no progress

  // INTERRUPT LATENCY
  localparam int IRQ_LATENCY_LIMIT = 16;
  logic [15:0]     int_mask_shadow = INT_MASK_RESET;
  longint          irq_pending[$];      // failing completions waiting for irq
  int              irq_latency_max = -1;
  int              irq_latency_count;

  always @(posedge clk) edge_count <= edge_count + 1;

  initial begin
    edge_count   = 0;
    axi_awvalid  = 1'b0;
    axi_wvalid   = 1'b0;
    axi_arvalid  = 1'b0;
    axi_bready   = 1'b0;
    axi_rready   = 1'b0;
    apb_psel     = 1'b0;
    apb_penable  = 1'b0;
    apb_pwrite   = 1'b0;
    apb_paddr    = '0;
    apb_pwdata   = '0;
    apb_pstrb    = '0;
    apb_pprot    = '0;
    fab_txreq_rd_credit = 1'b0;
    fab_txreq_wr_credit = 1'b0;
    fab_txrsp_credit    = 1'b0;
    fab_txdat_credit    = 1'b0;
    fab_rxreq_valid     = 1'b0;
    fab_rxrsp_valid     = 1'b0;
    fab_rxdat_valid     = 1'b0;
    fab_rxreq           = '0;
    fab_rxrsp           = '0;
    fab_rxdat           = '0;
    fab_rxdat_data      = '0;
    fab_rxdat_poison    = '0;
  end

  // CYCLE ENGINE
  // One process samples every port at the edge and computes the next cycle's drives, so the
  // models see the handshakes of a cycle in a fixed order: AW before AR, fabric before B and R.
  always @(posedge clk) begin
    if (engine_on) engine_step();
  end

  function automatic void reset_models();
    ref_model.reset();
    traffic.reset();
    aw_current   = null;
    ar_current   = null;
    w_list.delete();
    w_beat_index = 0;
    w_driving    = 0;
    irq_pending.delete();
    int_mask_shadow = INT_MASK_RESET;
  endfunction

  function automatic void drive_idle();
    axi_awvalid <= 1'b0;
    axi_wvalid  <= 1'b0;
    axi_arvalid <= 1'b0;
    axi_bready  <= 1'b0;
    axi_rready  <= 1'b0;
  endfunction

  function automatic void engine_step();
    bit in_reset = !rst_n;
    cycle        = edge_count;
    mkc_tb_cycle = cycle;

    if (in_reset && !release_request) begin
      if (!reset_handled) reset_models();
      reset_handled = 1;
      drive_idle();
      home.in_reset = 1;
      home.step(cycle);
      drive_fabric();
      last_progress = cycle;
      return;
    end

    // Released at this edge: the next edge is the first to see rst_n high and starts cycle 1.
    if (in_reset) begin
      if (!reset_handled) reset_models();
      rst_n <= 1'b1;
      release_request     = 0;
      reset_release_cycle = cycle + 2;
      drive_idle();
      home.in_reset = 1;
      home.step(cycle);
      drive_fabric();
      last_progress = cycle;
      return;
    end
    reset_handled = 0;

    // requests accepted in this cycle, the write first
    if (axi_awvalid && axi_awready) begin
      ref_model.aw_accepted(aw_current, cycle);
      if (!aw_current.w_early) aw_current.w_ready_cycle = cycle + 1 + aw_current.w_lag;
      aw_current    = null;
      last_progress = cycle;
    end
    if (axi_wvalid && axi_wready) begin
      ref_model.w_beat(w_list[0], w_beat_index, cycle);
      w_beat_index++;
      if (w_beat_index > w_list[0].len) begin
        void'(w_list.pop_front());
        w_beat_index = 0;
      end
      w_driving     = 0;
      last_progress = cycle;
    end
    if (axi_arvalid && axi_arready) begin
      ref_model.ar_accepted(ar_current, cycle);
      ar_current    = null;
      last_progress = cycle;
    end

    ref_model.step(cycle);

    // fabric
    home.in_reset       = 0;
    home.txreq_rd_valid = fab_txreq_rd_valid;
    home.txreq_rd       = fab_txreq_rd;
    home.txreq_wr_valid = fab_txreq_wr_valid;
    home.txreq_wr       = fab_txreq_wr;
    home.txrsp_valid    = fab_txrsp_valid;
    home.txrsp          = fab_txrsp;
    home.txdat_valid    = fab_txdat_valid;
    home.txdat          = fab_txdat;
    home.txdat_data     = line_data_t'(fab_txdat_data);
    home.txdat_mask     = line_mask_t'(fab_txdat_mask);
    home.txdat_poison   = line_poison_t'(fab_txdat_poison);
    home.rxreq_credit   = fab_rxreq_credit;
    home.rxrsp_credit   = fab_rxrsp_credit;
    home.rxdat_credit   = fab_rxdat_credit;
    if (fab_txreq_rd_valid || fab_txreq_wr_valid || fab_txrsp_valid || fab_txdat_valid) begin
      last_progress = cycle;
    end
    home.step(cycle);
    drive_fabric();
    measure_irq();

    // responses
    if (axi_bvalid && axi_bready) begin
      ref_model.b_response(int'(axi_bid), int'(axi_bresp), cycle);
      last_progress = cycle;
    end
    if (axi_rvalid && axi_rready) begin
      ref_model.r_beat(int'(axi_rid), beat_data_t'(axi_rdata), int'(axi_rresp), axi_rlast,
                       beat_poison_t'(axi_ruser), cycle);
      last_progress = cycle;
    end
    if (apb_psel && apb_penable && apb_pready && !apb_polling) last_progress = cycle;

    if (cfg.verbose > 2 && cycle < reset_release_cycle + 40 || cycle >= cfg.trace_from && cycle < cfg.trace_to) begin
      mkc_tb_note($sformatf(
                  "ports: rx valid %b%b%b credit %b%b%b, tx credit %b%b%b%b valid %b%b%b%b, pready %b",
                  fab_rxreq_valid,
                  fab_rxrsp_valid,
                  fab_rxdat_valid,
                  fab_rxreq_credit,
                  fab_rxrsp_credit,
                  fab_rxdat_credit,
                  fab_txreq_rd_credit,
                  fab_txreq_wr_credit,
                  fab_txrsp_credit,
                  fab_txdat_credit,
                  fab_txreq_rd_valid,
                  fab_txreq_wr_valid,
                  fab_txrsp_valid,
                  fab_txdat_valid,
                  apb_pready
                  ));
    end

    observer.step(cycle);
    traffic.fill(cycle);
    drive_axi();

    if (cfg.verbose > 0 && cycle % 5000 == 0) begin
      mkc_tb_note($sformatf(
                  "progress: B %0d, R bursts %0d, lines committed %0d, read %0d, open bursts %0d",
                  ref_model.b_count,
                  ref_model.r_burst_count,
                  ref_model.lines_committed,
                  ref_model.lines_read,
                  ref_model.bursts_open
                  ));
    end
    if (cycle == cfg.dump_at) begin
      mkc_tb_note("state dump");
      ref_model.dump_state();
      home.dump_state();
    end
    if (cycle - last_progress > cfg.watchdog_cycles) begin
      mkc_tb_error($sformatf("watchdog: nothing moved for %0d cycles", cfg.watchdog_cycles));
      ref_model.dump_state();
      home.dump_state();
      finish_test();
    end
    if (cycle > cfg.max_cycles) begin
      mkc_tb_error($sformatf("run passed %0d cycles", cfg.max_cycles));
      finish_test();
    end
    if (mkc_tb_errors >= mkc_tb_error_limit) finish_test();
  endfunction

  // From a failing write completion at fab_rxrsp to irq high, for unmasked types only.
  function automatic void measure_irq();
    if (fab_rxrsp_valid && fab_rxrsp.kind == FAB_COMPLETION && fab_rxrsp.status != FAB_OK &&
        int'(fab_rxrsp.tag) < NUM_WR_TRACKERS) begin
      int kind = (fab_rxrsp.status == FAB_DATA_ERR) ? int'(ERR_WR_CMP_DATA) : int'(ERR_WR_CMP_NONDATA);
      if (!int_mask_shadow[kind]) irq_pending.push_back(cycle);
    end
    if (!irq) return;
    foreach (irq_pending[position]) begin
      int latency = int'(cycle - irq_pending[position]);
      if (latency > irq_latency_max) irq_latency_max = latency;
      irq_latency_count++;
      if (latency > IRQ_LATENCY_LIMIT) begin
        mkc_tb_error($sformatf(
                     "irq high %0d cycles after the failing completion in cycle %0d, limit %0d",
                     latency,
                     irq_pending[position],
                     IRQ_LATENCY_LIMIT
                     ));
      end
    end
    irq_pending.delete();
  endfunction

  function automatic void drive_fabric();
    fab_txreq_rd_credit <= home.credit_out[0];
    fab_txreq_wr_credit <= home.credit_out[1];
    fab_txrsp_credit    <= home.credit_out[2];
    fab_txdat_credit    <= home.credit_out[3];
    fab_rxreq_valid     <= home.rxreq_valid;
    fab_rxreq           <= home.rxreq;
    fab_rxrsp_valid     <= home.rxrsp_valid;
    fab_rxrsp           <= home.rxrsp;
    fab_rxdat_valid     <= home.rxdat_valid;
    fab_rxdat           <= home.rxdat;
    fab_rxdat_data      <= home.rxdat_data[DATA_WIDTH-1:0];
    fab_rxdat_poison    <= home.rxdat_poison[POISON_W-1:0];
  endfunction

  // AXI MASTER
  function automatic void drive_axi();
    if (aw_current == null && traffic.aw_queue.size() > 0 && mkc_tb_percent(
            cfg.aw_valid_percent
        ) && (cfg.write_line_limit == 0 || ref_model.write_lines_open == 0 ||
              ref_model.write_lines_open + traffic.aw_queue[0].ops.size() <=
              cfg.write_line_limit)) begin
      aw_current = traffic.aw_queue.pop_front();
      aw_current.w_ready_cycle  = aw_current.w_early ? cycle + 1 : NEVER;
      aw_current.aw_valid_cycle = cycle + 1 + (aw_current.w_early ? aw_current.aw_lag : 0);
      w_list.push_back(aw_current);
    end
    axi_awvalid <= (aw_current != null && aw_current.aw_valid_cycle <= cycle + 1);
    if (aw_current != null) begin
      axi_awid    <= ID_W'(aw_current.id);
      axi_awaddr  <= ADDR_W'(aw_current.addr);
      axi_awlen   <= LEN_W'(aw_current.len);
      axi_awsize  <= 3'(aw_current.size);
      axi_awburst <= 2'(aw_current.kind);
      axi_awuser  <= {aw_current.nosnoop, aw_current.relaxed, 5'(aw_current.stream)};
    end

    if (!w_driving && w_list.size() > 0 && w_list[0].w_ready_cycle <= cycle + 1 && mkc_tb_percent(
            cfg.w_valid_percent
        )) begin
      w_driving = 1;
    end
    axi_wvalid <= w_driving;
    if (w_driving) begin
      axi_wdata <= w_list[0].wdata[w_beat_index][DATA_WIDTH-1:0];
      axi_wstrb <= w_list[0].wstrb[w_beat_index][STRB_W-1:0];
      axi_wuser <= w_list[0].wuser[w_beat_index][POISON_W-1:0];
      axi_wlast <= (w_beat_index == w_list[0].len);
    end

    if (ar_current == null && traffic.ar_queue.size() > 0 && mkc_tb_percent(
            cfg.ar_valid_percent
        )) begin
      ar_current = traffic.ar_queue.pop_front();
    end
    axi_arvalid <= (ar_current != null);
    if (ar_current != null) begin
      axi_arid    <= ID_W'(ar_current.id);
      axi_araddr  <= ADDR_W'(ar_current.addr);
      axi_arlen   <= LEN_W'(ar_current.len);
      axi_arsize  <= 3'(ar_current.size);
      axi_arburst <= 2'(ar_current.kind);
      axi_aruser  <= {ar_current.nosnoop, ar_current.relaxed, 5'(ar_current.stream)};
    end

    axi_bready <= mkc_tb_percent(cfg.bready_percent);
    axi_rready <= mkc_tb_percent(cfg.rready_percent);
  endfunction

  // APB MASTER
  // The access cycle is returned so the models know from which cycle a write holds.
  task automatic apb_access(input bit write, input int address, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr,
                            output longint access_cycle);
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= APB_ADDR_W'(address);
    apb_pwdata  <= wdata;
    apb_pstrb   <= write ? strobe : 4'h0;
    apb_pprot   <= 3'($urandom_range(7));
    @(posedge clk);
    apb_penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
    end
    access_cycle = edge_count;
    rdata        = apb_prdata;
    slverr       = apb_pslverr;
    if (write && address == int'(REG_INT_MASK) && !slverr) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (strobe[lane]) int_mask_shadow[lane*8+:8] = wdata[lane*8+:8];
      end
      int_mask_shadow[14:13] = 2'b00;
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(input int address, output logic [31:0] rdata, output bit slverr);
    longint access_cycle;
    apb_access(0, address, '0, 4'h0, rdata, slverr, access_cycle);
  endtask

  task automatic apb_write(input int address, input logic [31:0] wdata, input logic [3:0] strobe,
                           output bit slverr, output longint access_cycle);
    logic [31:0] rdata;
    apb_access(1, address, wdata, strobe, rdata, slverr, access_cycle);
  endtask

  task automatic expect_read(input int address, input logic [31:0] expected, input bit expect_error,
                             input string name);
    logic [31:0] rdata;
    bit          slverr;
    apb_read(address, rdata, slverr);
    if (slverr != expect_error) begin
      mkc_tb_error(
          $sformatf(
          "APB read of %s (0x%03h) PSLVERR %0d, expected %0d", name, address, slverr, expect_error
          ));
    end
    if (rdata !== expected) begin
      mkc_tb_error(
          $sformatf(
          "APB read of %s (0x%03h) returned 0x%08h, expected 0x%08h", name, address, rdata, expected
          ));
    end
  endtask

  task automatic write_late_mode(int stream, bit late);
    bit     slverr;
    longint access_cycle;
    apb_write(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_CTRL), {31'd0, late}, 4'hF,
              slverr, access_cycle);
    if (slverr) mkc_tb_error($sformatf("APB write of S_CTRL[%0d] got PSLVERR", stream));
    ref_model.note_late_mode(stream, late, access_cycle);
  endtask

  // RESET
  task automatic assert_reset(int cycles);
    #0.7 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    release_request = 1;
    @(posedge clk);
    while (!rst_n) @(posedge clk);
  endtask

  // TEST FLOW
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits until every accepted request is answered and the home is idle.
  task automatic wait_quiet();
    forever begin
      @(posedge clk);
      if (traffic.done() && aw_current == null && ar_current == null && w_list.size() == 0 &&
          ref_model.quiet() && home.idle())
        break;
    end
    wait_cycles(8);
  endtask

  function automatic void final_checks();
    ref_model.final_check();
    observer.sweep(cycle);
    check_final_memory();
  endfunction

  // Lines end as the writes applied at the home, in acceptance order per line.
  function automatic void check_final_memory();
    mkc_tb_line_state state;
    foreach (memory.lines[line]) begin
      line_data_t expected;
      int         newest = 0;
      state    = memory.lines[line];
      expected = mkc_tb_memory::initial_data(line);
      if (state.blocked) begin
        mkc_tb_error($sformatf("line 0x%0h still blocked at the end", line));
        continue;
      end
      foreach (state.versions[position]) begin
        mkc_tb_version version = state.versions[position];
        if (version.writer == null) continue;
        if (version.writer.age < newest) begin
          mkc_tb_error($sformatf(
                       "line 0x%0h: %s became visible after a younger write of the line",
                       line,
                       version.writer.describe()
                       ));
        end
        newest = int'(version.writer.age);
        for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
          if (version.mask[byte_index])
            expected[byte_index*8+:8] = version.writer.data[byte_index*8+:8];
        end
      end
      if (expected !== state.data) begin
        mkc_tb_error($sformatf("line 0x%0h ends as\n  %h\n  expected %h", line, state.data, expected
                     ));
      end
    end
  endfunction

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1;
    $display(
        "SUMMARY: cycles %0d, bursts B %0d R %0d, lines committed %0d aborted %0d read %0d, retries %0d, home waits %0d, flags checked %0d",
        cycle, ref_model.b_count, ref_model.r_burst_count, ref_model.lines_committed,
        ref_model.lines_aborted, ref_model.lines_read, home.retries, home.blocked_waits,
        observer.flags_checked);
    foreach (irq_pending[position]) begin
      mkc_tb_error($sformatf(
                   "irq never rose after the failing completion in cycle %0d", irq_pending[position]
                   ));
    end
    if (irq_latency_count > 0) begin
      $display("NOTE: irq measured after %0d failing completions", irq_latency_count);
      $display("RESULT irq_latency_max=%0d", irq_latency_max);
    end
    if (mkc_tb_errors == 0) $display("TEST PASSED %s", cfg.test);
    else $display("TEST FAILED: %s (%0d errors)", mkc_tb_first_error, mkc_tb_errors);
    $finish;
  endfunction

  // The worked examples of the slice hash, for 8 and 4 slices.
  function automatic void check_slice_examples();
    longint addresses[3] = '{48'h40, 48'h1C0, 48'h1234_5678_9ABC};
    int     folds[3]     = '{1, 7, 6};
    foreach (addresses[index]) begin
      if (mkc_tb_slice(
              addresses[index] >> OFFSET_W, 8
          ) != folds[index] || mkc_tb_slice(
              addresses[index] >> OFFSET_W, 4
          ) != (folds[index] & 3)) begin
        mkc_tb_error($sformatf("slice hash of 0x%0h is not %0d", addresses[index], folds[index]));
      end
    end
  endfunction

  `include "mkc_tb_lifetime.svh"
  `include "tb_iocu_tests.svh"
  `include "tb_iocu_tests_log_order.svh"

  initial begin
    cfg = new();
    cfg.set_build(DATA_WIDTH, NUM_WR_TRACKERS, NUM_RD_TRACKERS, NUM_STREAMS, NUM_SLICES);
    void'($value$plusargs("test=%s", cfg.test));
    void'($value$plusargs("seed=%d", cfg.seed));
    memory    = new();
    ref_model = new(cfg, memory);
    observer  = new(cfg, memory);
    observer.ref_model = ref_model;
    home      = new(cfg, memory, ref_model);
    configure_test();
    cfg.read_plusargs();
    traffic = new(cfg, observer);
    check_slice_examples();
    $display("NOTE: test %s seed %0d data %0d trackers %0d+%0d streams %0d slices %0d", cfg.test,
             cfg.seed, DATA_WIDTH, NUM_WR_TRACKERS, NUM_RD_TRACKERS, NUM_STREAMS, NUM_SLICES);
    engine_on = 1;
    run_test();
    final_checks();
    finish_test();
  end

endmodule
