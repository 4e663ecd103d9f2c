// Home testbench with a bridge, caching agents, a memory and the reference model.
`timescale 1ns / 1ps

module tb_home
  import mkc_fabric_pkg::*;
  import mkc_hn_tb_pkg::*;
#(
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
  localparam int unsigned STRB_W = DATA_WIDTH / 8;
  localparam int unsigned POISON_W = DATA_WIDTH / 64;

  // CLOCK AND RESETS
  logic clk           = 1'b0;
  logic rst_n         = 1'b1;
  logic io_link_rst_n = 1'b0;

  always #1.5 clk = ~clk;

  initial #0.5 rst_n = 1'b0;

  // PORTS
  logic [SLICE_W-1:0]       slice_id;

  logic                     io_rxreq_rd_valid;
  mkc_fab_req_t             io_rxreq_rd;
  logic                     io_rxreq_rd_credit;
  logic                     io_rxreq_wr_valid;
  mkc_fab_req_t             io_rxreq_wr;
  logic                     io_rxreq_wr_credit;
  logic                     io_rxrsp_valid;
  mkc_fab_ack_t             io_rxrsp;
  logic                     io_rxrsp_credit;
  logic                     io_rxdat_valid;
  mkc_fab_wdat_t            io_rxdat;
  logic [DATA_WIDTH-1:0]    io_rxdat_data;
  logic [STRB_W-1:0]        io_rxdat_mask;
  logic [POISON_W-1:0]      io_rxdat_poison;
  logic                     io_rxdat_credit;
  logic                     io_txreq_valid;
  mkc_fab_rxreq_t           io_txreq;
  logic                     io_txreq_credit;
  logic                     io_txrsp_valid;
  mkc_fab_rxrsp_t           io_txrsp;
  logic                     io_txrsp_credit;
  logic                     io_txdat_valid;
  mkc_fab_rdat_t            io_txdat;
  logic [DATA_WIDTH-1:0]    io_txdat_data;
  logic [POISON_W-1:0]      io_txdat_poison;
  logic                     io_txdat_credit;

  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid;
  mkc_chi_req_t             cpu_rxreq [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit;
  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid;
  mkc_chi_rsp_t             cpu_rxrsp [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit;
  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid;
  mkc_chi_wdat_t            cpu_rxdat [NUM_CPU_PORTS];
  logic [DATA_WIDTH-1:0]    cpu_rxdat_data [NUM_CPU_PORTS];
  logic [POISON_W-1:0]      cpu_rxdat_poison [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit;
  logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid;
  mkc_chi_rxreq_t           cpu_txreq [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit;
  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid;
  mkc_chi_rxrsp_t           cpu_txrsp [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit;
  logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid;
  mkc_chi_rdat_t            cpu_txdat [NUM_CPU_PORTS];
  logic [DATA_WIDTH-1:0]    cpu_txdat_data [NUM_CPU_PORTS];
  logic [POISON_W-1:0]      cpu_txdat_poison [NUM_CPU_PORTS];
  logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit;

  logic                     mem_awvalid;
  logic                     mem_awready;
  logic [MEM_ID_W-1:0]      mem_awid;
  logic [ADDR_W-1:0]        mem_awaddr;
  logic [MEM_LEN_W-1:0]     mem_awlen;
  logic [2:0]               mem_awsize;
  logic [1:0]               mem_awburst;
  logic                     mem_wvalid;
  logic                     mem_wready;
  logic [DATA_WIDTH-1:0]    mem_wdata;
  logic [STRB_W-1:0]        mem_wstrb;
  logic                     mem_wlast;
  logic [POISON_W-1:0]      mem_wuser;
  logic                     mem_bvalid;
  logic                     mem_bready;
  logic [MEM_ID_W-1:0]      mem_bid;
  logic [1:0]               mem_bresp;
  logic                     mem_arvalid;
  logic                     mem_arready;
  logic [MEM_ID_W-1:0]      mem_arid;
  logic [ADDR_W-1:0]        mem_araddr;
  logic [MEM_LEN_W-1:0]     mem_arlen;
  logic [2:0]               mem_arsize;
  logic [1:0]               mem_arburst;
  logic                     mem_rvalid;
  logic                     mem_rready;
  logic [MEM_ID_W-1:0]      mem_rid;
  logic [DATA_WIDTH-1:0]    mem_rdata;
  logic [1:0]               mem_rresp;
  logic                     mem_rlast;
  logic [POISON_W-1:0]      mem_ruser;

  logic                     apb_psel;
  logic                     apb_penable;
  logic                     apb_pwrite;
  logic [APB_ADDR_W-1:0]    apb_paddr;
  logic [31:0]              apb_pwdata;
  logic [3:0]               apb_pstrb;
  logic [2:0]               apb_pprot;
  logic                     apb_pready;
  logic [31:0]              apb_prdata;
  logic                     apb_pslverr;
  logic                     irq;
  logic                     irq_fatal;

  mkc_home #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .IO_WRITE_TAGS     (IO_WRITE_TAGS),
    .EVICT_TRACKERS    (EVICT_TRACKERS),
    .SF_SETS           (SF_SETS),
    .SF_WAYS           (SF_WAYS),
    .NUM_SLICES        (NUM_SLICES)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .io_link_rst_n      (io_link_rst_n),
    .slice_id           (slice_id),
    .io_rxreq_rd_valid  (io_rxreq_rd_valid),
    .io_rxreq_rd        (io_rxreq_rd),
    .io_rxreq_rd_credit (io_rxreq_rd_credit),
    .io_rxreq_wr_valid  (io_rxreq_wr_valid),
    .io_rxreq_wr        (io_rxreq_wr),
    .io_rxreq_wr_credit (io_rxreq_wr_credit),
    .io_rxrsp_valid     (io_rxrsp_valid),
    .io_rxrsp           (io_rxrsp),
    .io_rxrsp_credit    (io_rxrsp_credit),
    .io_rxdat_valid     (io_rxdat_valid),
    .io_rxdat           (io_rxdat),
    .io_rxdat_data      (io_rxdat_data),
    .io_rxdat_mask      (io_rxdat_mask),
    .io_rxdat_poison    (io_rxdat_poison),
    .io_rxdat_credit    (io_rxdat_credit),
    .io_txreq_valid     (io_txreq_valid),
    .io_txreq           (io_txreq),
    .io_txreq_credit    (io_txreq_credit),
    .io_txrsp_valid     (io_txrsp_valid),
    .io_txrsp           (io_txrsp),
    .io_txrsp_credit    (io_txrsp_credit),
    .io_txdat_valid     (io_txdat_valid),
    .io_txdat           (io_txdat),
    .io_txdat_data      (io_txdat_data),
    .io_txdat_poison    (io_txdat_poison),
    .io_txdat_credit    (io_txdat_credit),
    .cpu_rxreq_valid    (cpu_rxreq_valid),
    .cpu_rxreq          (cpu_rxreq),
    .cpu_rxreq_credit   (cpu_rxreq_credit),
    .cpu_rxrsp_valid    (cpu_rxrsp_valid),
    .cpu_rxrsp          (cpu_rxrsp),
    .cpu_rxrsp_credit   (cpu_rxrsp_credit),
    .cpu_rxdat_valid    (cpu_rxdat_valid),
    .cpu_rxdat          (cpu_rxdat),
    .cpu_rxdat_data     (cpu_rxdat_data),
    .cpu_rxdat_poison   (cpu_rxdat_poison),
    .cpu_rxdat_credit   (cpu_rxdat_credit),
    .cpu_txreq_valid    (cpu_txreq_valid),
    .cpu_txreq          (cpu_txreq),
    .cpu_txreq_credit   (cpu_txreq_credit),
    .cpu_txrsp_valid    (cpu_txrsp_valid),
    .cpu_txrsp          (cpu_txrsp),
    .cpu_txrsp_credit   (cpu_txrsp_credit),
    .cpu_txdat_valid    (cpu_txdat_valid),
    .cpu_txdat          (cpu_txdat),
    .cpu_txdat_data     (cpu_txdat_data),
    .cpu_txdat_poison   (cpu_txdat_poison),
    .cpu_txdat_credit   (cpu_txdat_credit),
    .mem_awvalid        (mem_awvalid),
    .mem_awready        (mem_awready),
    .mem_awid           (mem_awid),
    .mem_awaddr         (mem_awaddr),
    .mem_awlen          (mem_awlen),
    .mem_awsize         (mem_awsize),
    .mem_awburst        (mem_awburst),
    .mem_wvalid         (mem_wvalid),
    .mem_wready         (mem_wready),
    .mem_wdata          (mem_wdata),
    .mem_wstrb          (mem_wstrb),
    .mem_wlast          (mem_wlast),
    .mem_wuser          (mem_wuser),
    .mem_bvalid         (mem_bvalid),
    .mem_bready         (mem_bready),
    .mem_bid            (mem_bid),
    .mem_bresp          (mem_bresp),
    .mem_arvalid        (mem_arvalid),
    .mem_arready        (mem_arready),
    .mem_arid           (mem_arid),
    .mem_araddr         (mem_araddr),
    .mem_arlen          (mem_arlen),
    .mem_arsize         (mem_arsize),
    .mem_arburst        (mem_arburst),
    .mem_rvalid         (mem_rvalid),
    .mem_rready         (mem_rready),
    .mem_rid            (mem_rid),
    .mem_rdata          (mem_rdata),
    .mem_rresp          (mem_rresp),
    .mem_rlast          (mem_rlast),
    .mem_ruser          (mem_ruser),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_pready         (apb_pready),
    .apb_prdata         (apb_prdata),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
    .irq_fatal          (irq_fatal)
  );

  // MODELS
  mkc_hn_tb_config  cfg;
  mkc_hn_tb_lines   pool;
  mkc_hn_tb_monitor monitor;
  mkc_hn_tb_memory  memory;
  mkc_hn_tb_bridge  bridge;
  mkc_hn_tb_agent   agents[NUM_CPU_PORTS];

  // ENGINE STATE
  longint            edge_count;     // cycles since time zero, read before the edge updates it
  longint            cycle;
  longint            last_progress;
  bit                reset_handled;
  bit                release_request;
  bit                engine_on;
  bit                test_done;
  bit                apb_polling;    // background register polls are no progress
  longint            reset_cycle_one = -1;  // cycle 1 after the last main reset
  longint            link_cycle_one = -1;   // cycle 1 after the last link reset
  longint            link_release_cycle_one = -1;  // the same, known to the releasing task
  mkc_hn_io_wires_t  io_wires;
  mkc_hn_cpu_wires_t cpu_wires[NUM_CPU_PORTS];
  mkc_hn_mem_wires_t mem_wires;

  // FIRST-CYCLE REGISTER READ
  // A read of ID whose setup phase is the cycle the reset is released, so its access phase
  // is cycle 1. The engine drives it, because only the engine knows the release edge.
  bit                first_read_armed;
  int                first_read_step;
  bit                first_read_done;
  localparam logic [31:0] ID_VALUE = 32'h4D4B_4801;

  always @(posedge clk) edge_count <= edge_count + 1;

  initial begin
    edge_count         = 0;
    slice_id           = '0;
    io_rxreq_rd_valid  = 1'b0;
    io_rxreq_wr_valid  = 1'b0;
    io_rxrsp_valid     = 1'b0;
    io_rxdat_valid     = 1'b0;
    io_rxreq_rd        = '0;
    io_rxreq_wr        = '0;
    io_rxrsp           = '0;
    io_rxdat           = '0;
    io_rxdat_data      = '0;
    io_rxdat_mask      = '0;
    io_rxdat_poison    = '0;
    io_txreq_credit    = 1'b0;
    io_txrsp_credit    = 1'b0;
    io_txdat_credit    = 1'b0;
    cpu_rxreq_valid    = '0;
    cpu_rxrsp_valid    = '0;
    cpu_rxdat_valid    = '0;
    cpu_txreq_credit   = '0;
    cpu_txrsp_credit   = '0;
    cpu_txdat_credit   = '0;
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      cpu_rxreq[port]        = '0;
      cpu_rxrsp[port]        = '0;
      cpu_rxdat[port]        = '0;
      cpu_rxdat_data[port]   = '0;
      cpu_rxdat_poison[port] = '0;
    end
    mem_awready = 1'b0;
    mem_wready  = 1'b0;
    mem_arready = 1'b0;
    mem_bvalid  = 1'b0;
    mem_bid     = '0;
    mem_bresp   = '0;
    mem_rvalid  = 1'b0;
    mem_rid     = '0;
    mem_rdata   = '0;
    mem_rresp   = '0;
    mem_rlast   = 1'b0;
    mem_ruser   = '0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    apb_pprot   = '0;
  end

  // CYCLE ENGINE
  // One process samples every port at the edge and computes the next cycle's drives, so the
  // models and the monitor see each cycle's messages in a fixed order.
  always @(posedge clk) begin
    if (engine_on) engine_step();
  end

  function automatic void sample_ports();
    io_wires.rxreq_rd_valid  = io_rxreq_rd_valid;
    io_wires.rxreq_rd        = io_rxreq_rd;
    io_wires.rxreq_rd_credit = io_rxreq_rd_credit;
    io_wires.rxreq_wr_valid  = io_rxreq_wr_valid;
    io_wires.rxreq_wr        = io_rxreq_wr;
    io_wires.rxreq_wr_credit = io_rxreq_wr_credit;
    io_wires.rxrsp_valid     = io_rxrsp_valid;
    io_wires.rxrsp           = io_rxrsp;
    io_wires.rxrsp_credit    = io_rxrsp_credit;
    io_wires.rxdat_valid     = io_rxdat_valid;
    io_wires.rxdat           = io_rxdat;
    io_wires.rxdat_data      = mkc_hn_line_t'(io_rxdat_data);
    io_wires.rxdat_mask      = mkc_hn_mask_t'(io_rxdat_mask);
    io_wires.rxdat_poison    = mkc_hn_poison_t'(io_rxdat_poison);
    io_wires.rxdat_credit    = io_rxdat_credit;
    io_wires.txreq_valid     = io_txreq_valid;
    io_wires.txreq           = io_txreq;
    io_wires.txreq_credit    = io_txreq_credit;
    io_wires.txrsp_valid     = io_txrsp_valid;
    io_wires.txrsp           = io_txrsp;
    io_wires.txrsp_credit    = io_txrsp_credit;
    io_wires.txdat_valid     = io_txdat_valid;
    io_wires.txdat           = io_txdat;
    io_wires.txdat_data      = mkc_hn_line_t'(io_txdat_data);
    io_wires.txdat_poison    = mkc_hn_poison_t'(io_txdat_poison);
    io_wires.txdat_credit    = io_txdat_credit;
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      cpu_wires[port].rxreq_valid  = cpu_rxreq_valid[port];
      cpu_wires[port].rxreq        = cpu_rxreq[port];
      cpu_wires[port].rxreq_credit = cpu_rxreq_credit[port];
      cpu_wires[port].rxrsp_valid  = cpu_rxrsp_valid[port];
      cpu_wires[port].rxrsp        = cpu_rxrsp[port];
      cpu_wires[port].rxrsp_credit = cpu_rxrsp_credit[port];
      cpu_wires[port].rxdat_valid  = cpu_rxdat_valid[port];
      cpu_wires[port].rxdat        = cpu_rxdat[port];
      cpu_wires[port].rxdat_data   = mkc_hn_line_t'(cpu_rxdat_data[port]);
      cpu_wires[port].rxdat_poison = mkc_hn_poison_t'(cpu_rxdat_poison[port]);
      cpu_wires[port].rxdat_credit = cpu_rxdat_credit[port];
      cpu_wires[port].txreq_valid  = cpu_txreq_valid[port];
      cpu_wires[port].txreq        = cpu_txreq[port];
      cpu_wires[port].txreq_credit = cpu_txreq_credit[port];
      cpu_wires[port].txrsp_valid  = cpu_txrsp_valid[port];
      cpu_wires[port].txrsp        = cpu_txrsp[port];
      cpu_wires[port].txrsp_credit = cpu_txrsp_credit[port];
      cpu_wires[port].txdat_valid  = cpu_txdat_valid[port];
      cpu_wires[port].txdat        = cpu_txdat[port];
      cpu_wires[port].txdat_data   = mkc_hn_line_t'(cpu_txdat_data[port]);
      cpu_wires[port].txdat_poison = mkc_hn_poison_t'(cpu_txdat_poison[port]);
      cpu_wires[port].txdat_credit = cpu_txdat_credit[port];
    end
    mem_wires.awvalid = mem_awvalid;
    mem_wires.awready = mem_awready;
    mem_wires.awid    = mem_awid;
    mem_wires.awaddr  = mem_awaddr;
    mem_wires.awlen   = mem_awlen;
    mem_wires.awsize  = mem_awsize;
    mem_wires.awburst = mem_awburst;
    mem_wires.wvalid  = mem_wvalid;
    mem_wires.wready  = mem_wready;
    mem_wires.wdata   = mkc_hn_line_t'(mem_wdata);
    mem_wires.wstrb   = mkc_hn_mask_t'(mem_wstrb);
    mem_wires.wlast   = mem_wlast;
    mem_wires.wuser   = mkc_hn_poison_t'(mem_wuser);
    mem_wires.bvalid  = mem_bvalid;
    mem_wires.bready  = mem_bready;
    mem_wires.bid     = mem_bid;
    mem_wires.bresp   = mem_bresp;
    mem_wires.arvalid = mem_arvalid;
    mem_wires.arready = mem_arready;
    mem_wires.arid    = mem_arid;
    mem_wires.araddr  = mem_araddr;
    mem_wires.arlen   = mem_arlen;
    mem_wires.arsize  = mem_arsize;
    mem_wires.arburst = mem_arburst;
    mem_wires.rvalid  = mem_rvalid;
    mem_wires.rready  = mem_rready;
    mem_wires.rid     = mem_rid;
    mem_wires.rdata   = mkc_hn_line_t'(mem_rdata);
    mem_wires.rresp   = mem_rresp;
    mem_wires.rlast   = mem_rlast;
    mem_wires.ruser   = mkc_hn_poison_t'(mem_ruser);
  endfunction

  function automatic bit ports_moved();
    if (io_rxreq_rd_valid || io_rxreq_wr_valid || io_rxrsp_valid || io_rxdat_valid) return 1;
    if (io_txreq_valid || io_txrsp_valid || io_txdat_valid) return 1;
    if (cpu_rxreq_valid != '0 || cpu_rxrsp_valid != '0 || cpu_rxdat_valid != '0) return 1;
    if (cpu_txreq_valid != '0 || cpu_txrsp_valid != '0 || cpu_txdat_valid != '0) return 1;
    if (mem_awvalid && mem_awready || mem_wvalid && mem_wready || mem_arvalid && mem_arready)
      return 1;
    if (mem_bvalid && mem_bready || mem_rvalid && mem_rready) return 1;
    return apb_psel && apb_penable && apb_pready && !apb_polling;
  endfunction

  function automatic void engine_step();
    bit in_reset = !rst_n;
    bit link_reset;
    cycle          = edge_count;
    mkc_hn_tb_cycle = cycle;

    // Released at this edge: the next edge is the first to see rst_n high and starts cycle 1.
    if (in_reset && release_request) begin
      rst_n <= 1'b1;
      io_link_rst_n <= 1'b1;
      release_request = 0;
      if (first_read_armed) first_read_step = 1;
    end
    first_cycle_read();
    link_reset = in_reset || !io_link_rst_n;
    if (in_reset) begin
      reset_handled = 1;
      last_progress = cycle;
    end else if (reset_handled) begin
      reset_handled   = 0;
      reset_cycle_one = cycle + 1;
    end

    sample_ports();
    memory.step(cycle, mem_wires, in_reset);
    monitor.step(cycle, io_wires, cpu_wires, mem_wires, in_reset, link_reset);
    if (!in_reset && apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
      monitor.register_write(int'(apb_paddr), apb_pwdata, apb_pstrb);
    end
    if (!link_reset && bridge.in_reset_q && !in_reset) link_cycle_one = cycle + 1;
    bridge.step(cycle, io_wires, link_reset);
    foreach (agents[port]) agents[port].step(cycle, cpu_wires[port], in_reset);
    drive_ports();
    if (!in_reset && ports_moved()) last_progress = cycle;

    if (cycle >= cfg.trace_from && cycle < cfg.trace_to) trace_ports();
    if (cycle - last_progress > cfg.watchdog_cycles) begin
      mkc_hn_tb_error($sformatf("watchdog: nothing moved for %0d cycles", cfg.watchdog_cycles));
      dump_state();
      finish_test();
    end
    if (cycle > cfg.max_cycles) begin
      mkc_hn_tb_error($sformatf("run passed %0d cycles", cfg.max_cycles));
      dump_state();
      finish_test();
    end
    if (mkc_hn_tb_errors + monitor.errors() >= mkc_hn_tb_error_limit) begin
      monitor.ref_model.settings.quiet = 1;
      monitor.ref_model.coherence.quiet = 1;
      finish_test();
    end
  endfunction

  function automatic void first_cycle_read();
    case (first_read_step)
      1: begin
        apb_psel    <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite  <= 1'b0;
        apb_paddr   <= '0;
        apb_pstrb   <= '0;
        first_read_step = 2;
      end
      2: begin
        apb_penable <= 1'b1;
        first_read_step = 3;
      end
      3: begin
        if (!apb_pready || apb_prdata !== ID_VALUE || apb_pslverr) begin
          mkc_hn_tb_error($sformatf(
                          "APB read of ID in cycle 1: PREADY %0d PRDATA 0x%08h PSLVERR %0d",
                          apb_pready,
                          apb_prdata,
                          apb_pslverr
                          ));
        end
        apb_psel        <= 1'b0;
        apb_penable     <= 1'b0;
        first_read_step  = 0;
        first_read_armed = 0;
        first_read_done  = 1;
      end
      default: ;
    endcase
  endfunction

  function automatic void drive_ports();
    io_rxreq_rd_valid <= bridge.rd_valid;
    io_rxreq_rd       <= bridge.rd;
    io_rxreq_wr_valid <= bridge.wr_valid;
    io_rxreq_wr       <= bridge.wr;
    io_rxrsp_valid    <= bridge.ack_valid;
    io_rxrsp          <= bridge.ack;
    io_rxdat_valid    <= bridge.dat_valid;
    io_rxdat          <= bridge.dat;
    io_rxdat_data     <= bridge.dat_data[DATA_WIDTH-1:0];
    io_rxdat_mask     <= bridge.dat_mask[STRB_W-1:0];
    io_rxdat_poison   <= bridge.dat_poison[POISON_W-1:0];
    io_txreq_credit   <= bridge.credit_out[0];
    io_txrsp_credit   <= bridge.credit_out[1];
    io_txdat_credit   <= bridge.credit_out[2];
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      cpu_rxreq_valid[port]  <= agents[port].req_valid;
      cpu_rxreq[port]        <= agents[port].req;
      cpu_rxrsp_valid[port]  <= agents[port].rsp_valid;
      cpu_rxrsp[port]        <= agents[port].rsp;
      cpu_rxdat_valid[port]  <= agents[port].dat_valid;
      cpu_rxdat[port]        <= agents[port].dat;
      cpu_rxdat_data[port]   <= agents[port].dat_data[DATA_WIDTH-1:0];
      cpu_rxdat_poison[port] <= agents[port].dat_poison[POISON_W-1:0];
      cpu_txreq_credit[port] <= agents[port].credit_out[0];
      cpu_txrsp_credit[port] <= agents[port].credit_out[1];
      cpu_txdat_credit[port] <= agents[port].credit_out[2];
    end
    mem_awready <= memory.awready;
    mem_wready  <= memory.wready;
    mem_arready <= memory.arready;
    mem_bvalid  <= memory.bvalid;
    mem_bid     <= MEM_ID_W'(memory.bid);
    mem_bresp   <= 2'(memory.bresp);
    mem_rvalid  <= memory.rvalid;
    mem_rid     <= MEM_ID_W'(memory.rid);
    mem_rdata   <= memory.rdata[DATA_WIDTH-1:0];
    mem_rresp   <= 2'(memory.rresp);
    mem_rlast   <= memory.rlast;
    mem_ruser   <= memory.ruser[POISON_W-1:0];
  endfunction

  function automatic void trace_ports();
    mkc_hn_tb_note($sformatf(
                   "io rx %b%b%b%b credit %b%b%b%b tx %b%b%b credit %b%b%b, cpu rx %b %b %b tx %b %b %b, mem aw %b%b w %b%b b %b%b ar %b%b r %b%b",
                   io_rxreq_rd_valid,
                   io_rxreq_wr_valid,
                   io_rxrsp_valid,
                   io_rxdat_valid,
                   io_rxreq_rd_credit,
                   io_rxreq_wr_credit,
                   io_rxrsp_credit,
                   io_rxdat_credit,
                   io_txreq_valid,
                   io_txrsp_valid,
                   io_txdat_valid,
                   io_txreq_credit,
                   io_txrsp_credit,
                   io_txdat_credit,
                   cpu_rxreq_valid,
                   cpu_rxrsp_valid,
                   cpu_rxdat_valid,
                   cpu_txreq_valid,
                   cpu_txrsp_valid,
                   cpu_txdat_valid,
                   mem_awvalid,
                   mem_awready,
                   mem_wvalid,
                   mem_wready,
                   mem_bvalid,
                   mem_bready,
                   mem_arvalid,
                   mem_arready,
                   mem_rvalid,
                   mem_rready
                   ));
  endfunction

  function automatic void dump_state();
    bridge.dump_state();
    foreach (agents[port]) agents[port].dump_state();
    memory.dump_state();
  endfunction

  // APB MASTER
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
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(input int address, output logic [31:0] rdata, output bit slverr);
    longint access_cycle;
    apb_access(0, address, '0, 4'h0, rdata, slverr, access_cycle);
  endtask

  task automatic apb_write(input int address, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit          slverr;
    longint      access_cycle;
    apb_access(1, address, wdata, 4'hF, rdata, slverr, access_cycle);
    if (slverr) mkc_hn_tb_error($sformatf("APB write of 0x%03h got PSLVERR", address));
  endtask

  task automatic expect_read(input int address, input logic [31:0] expected, input string name);
    logic [31:0] rdata;
    bit          slverr;
    apb_read(address, rdata, slverr);
    if (slverr) mkc_hn_tb_error($sformatf("APB read of %s (0x%03h) got PSLVERR", name, address));
    if (rdata !== expected) begin
      mkc_hn_tb_error(
          $sformatf(
          "APB read of %s (0x%03h) returned 0x%08h, expected 0x%08h", name, address, rdata, expected
          ));
    end
  endtask

  // RESETS
  // The main reset is asynchronous and is raised between edges. Its release and the link
  // reset are synchronous to clk.
  task automatic main_reset(int cycles);
    #0.7 rst_n = 1'b0;
    io_link_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    release_request = 1;
    @(posedge clk);
    while (!rst_n) @(posedge clk);
  endtask

  task automatic link_reset(int cycles);
    @(posedge clk);
    io_link_rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    io_link_rst_n <= 1'b1;
    link_release_cycle_one = edge_count + 2;
    @(posedge clk);
  endtask

  // TEST FLOW
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit models_done();
    if (!bridge.done() || !memory.idle()) return 0;
    foreach (agents[port]) if (!agents[port].done()) return 0;
    return 1;
  endfunction

  function automatic bit models_idle();
    if (!bridge.idle() || !memory.idle()) return 0;
    foreach (agents[port]) if (!agents[port].idle()) return 0;
    return 1;
  endfunction

  // Until every model has spent its traffic and nothing is open at any port.
  task automatic wait_done();
    forever begin
      @(posedge clk);
      if (models_done() || test_done) break;
    end
    wait_cycles(16);
  endtask

  task automatic wait_idle();
    forever begin
      @(posedge clk);
      if (models_idle() || test_done) break;
    end
    wait_cycles(8);
  endtask

  task automatic wait_until_cycle(longint target);
    while (edge_count < target) @(posedge clk);
  endtask

  function automatic void set_traffic(bit on);
    bridge.traffic_on = on;
    foreach (agents[port]) agents[port].traffic_on = on;
  endfunction

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1;
    monitor.final_check();
    monitor.summary();
    $display(
        "SUMMARY: cycles %0d, bridge requests %0d resends %0d commits %0d aborts %0d reads %0d, agent requests %0d, memory AR %0d AW %0d",
        cycle, bridge.requests, bridge.resends, bridge.commits, bridge.aborts, bridge.reads_done,
        agent_requests(), memory.ar_count, memory.aw_count);
    if (mkc_hn_tb_errors == 0 && monitor.errors() == 0) $display("TEST PASSED %s", cfg.test);
    else if (mkc_hn_tb_errors > 0) begin
      $display("TEST FAILED: %s (%0d errors)", mkc_hn_tb_first_error,
               mkc_hn_tb_errors + monitor.errors());
    end else begin
      $display("TEST FAILED: %s (%0d errors)", monitor.first_error(), monitor.errors());
    end
    $finish;
  endfunction

  function automatic int agent_requests();
    int total = 0;
    foreach (agents[port]) total += agents[port].requests;
    return total;
  endfunction

  `include "tb_home_tests.svh"

  initial begin
    cfg = new();
    cfg.set_build(DATA_WIDTH, NUM_CPU_PORTS, HOME_TRACKERS, IO_WRITE_TRACKERS, IO_WRITE_TAGS,
                  EVICT_TRACKERS, SF_SETS, SF_WAYS, NUM_SLICES);
    void'($value$plusargs("test=%s", cfg.test));
    void'($value$plusargs("seed=%d", cfg.seed));
    configure_test();
    cfg.read_plusargs();
    if (cfg.slice_id >= int'(NUM_SLICES)) cfg.slice_id = int'(NUM_SLICES) - 1;
    slice_id = SLICE_W'(cfg.slice_id);
    pool     = new(cfg);
    pool.build();
    monitor  = new(cfg);
    memory   = new(cfg);
    bridge   = new(cfg, pool);
    foreach (agents[port]) agents[port] = new(cfg, pool, monitor, port);
    foreach (pool.lines[index]) begin
      monitor.preload(pool.lines[index], memory.read_line(pool.lines[index]), '0);
    end
    $display("NOTE: test %s seed %0d %s", cfg.test, cfg.seed, cfg.describe());
    engine_on = 1;
    main_reset(4);
    run_test();
    finish_test();
  end

endmodule
