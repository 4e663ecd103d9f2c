localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

// MODELS
mkc_tb_config   cfg;
mkc_sys_config  sys_cfg;
mkc_tb_memory   bridge_memory;   // only for the traffic generator's flag list
mkc_tb_observer flag_list;
mkc_tb_traffic  traffic;
mkc_sys_board   board;
mkc_sys_fabric  fabric;
mkc_sys_memory  memory[NUM_SLICES];
mkc_sys_agent   agents[NUM_CPU_PORTS];

// ENGINE STATE
longint         edge_count;
longint         cycle;
longint         last_progress;
longint         cycle_one = -1;    // first cycle after the reset release
bit             release_request;
bit             engine_on;
bit             test_done;
mkc_tb_burst    aw_current;
mkc_tb_burst    ar_current;
mkc_tb_burst    w_list[$];
int             w_beat_index;
bit             w_driving;

// AXI RESPONSES
mkc_tb_burst    b_expected[int][$];
mkc_tb_burst    r_expected[int][$];
int             bursts_open;
int             b_count;
int             r_burst_count;
int             r_error_beats;
longint         read_line_cycles[$];
string          rate_name;  // throughput measured by this test
bit             rate_on_reads;
bit             rate_printed;

always @(posedge clk) edge_count <= edge_count + 1;

always @(posedge clk) begin
  if (engine_on) engine_step();
end

initial begin
  edge_count  = 0;
  axi_awvalid = 1'b0;
  axi_wvalid  = 1'b0;
  axi_arvalid = 1'b0;
  axi_bready  = 1'b0;
  axi_rready  = 1'b0;
  apb_psel    = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite  = 1'b0;
  apb_paddr   = '0;
  apb_pwdata  = '0;
  apb_pstrb   = '0;
  apb_pprot   = '0;
end

function automatic void drive_fabric_idle();
  fab_txreq_rd_credit <= 1'b0;
  fab_txreq_wr_credit <= 1'b0;
  fab_txrsp_credit    <= 1'b0;
  fab_txdat_credit    <= 1'b0;
  fab_rxreq_valid     <= 1'b0;
  fab_rxrsp_valid     <= 1'b0;
  fab_rxdat_valid     <= 1'b0;
  fab_rxreq           <= '0;
  fab_rxrsp           <= '0;
  fab_rxdat           <= '0;
  fab_rxdat_data      <= '0;
  fab_rxdat_poison    <= '0;
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    io_rxreq_rd_valid[slice] <= 1'b0;
    io_rxreq_wr_valid[slice] <= 1'b0;
    io_rxrsp_valid[slice]    <= 1'b0;
    io_rxdat_valid[slice]    <= 1'b0;
    io_rxreq_rd[slice]       <= '0;
    io_rxreq_wr[slice]       <= '0;
    io_rxrsp[slice]          <= '0;
    io_rxdat[slice]          <= '0;
    io_rxdat_data[slice]     <= '0;
    io_rxdat_mask[slice]     <= '0;
    io_rxdat_poison[slice]   <= '0;
    io_txreq_credit[slice]   <= 1'b0;
    io_txrsp_credit[slice]   <= 1'b0;
    io_txdat_credit[slice]   <= 1'b0;
    cpu_rxreq_valid[slice]   <= '0;
    cpu_rxrsp_valid[slice]   <= '0;
    cpu_rxdat_valid[slice]   <= '0;
    cpu_txreq_credit[slice]  <= '0;
    cpu_txrsp_credit[slice]  <= '0;
    cpu_txdat_credit[slice]  <= '0;
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      cpu_rxreq[slice][port]        <= '0;
      cpu_rxrsp[slice][port]        <= '0;
      cpu_rxdat[slice][port]        <= '0;
      cpu_rxdat_data[slice][port]   <= '0;
      cpu_rxdat_poison[slice][port] <= '0;
    end
    mem_awready[slice] <= 1'b0;
    mem_wready[slice]  <= 1'b0;
    mem_arready[slice] <= 1'b0;
    mem_bvalid[slice]  <= 1'b0;
    mem_rvalid[slice]  <= 1'b0;
    mem_bid[slice]     <= '0;
    mem_bresp[slice]   <= '0;
    mem_rid[slice]     <= '0;
    mem_rdata[slice]   <= '0;
    mem_rresp[slice]   <= '0;
    mem_rlast[slice]   <= 1'b0;
    mem_ruser[slice]   <= '0;
  end
endfunction

// CYCLE ENGINE
// Every port is sampled at the edge, the models take what arrived, and the drives for the
// next cycle go out as nonblocking assignments.
function automatic void engine_step();
  cycle        = edge_count;
  mkc_tb_cycle = cycle;
  if (!rst_n) begin
    if (release_request) begin
      rst_n <= 1'b1;
      release_request = 0;
      cycle_one = cycle + 1;
    end
    drive_fabric_idle();
    last_progress = cycle;
    return;
  end

  sample_axi_requests();
  sample_bridge_fabric();
  for (int slice = 0; slice < NUM_SLICES; slice++) sample_home(slice);
  for (int slice = 0; slice < NUM_SLICES; slice++) sample_memory(slice);
  for (int port = 0; port < NUM_CPU_PORTS; port++) sample_agent(port);
  sample_axi_responses();
  if (cycle == cycle_one + SF_SETS / 4 + 15) check_first_credits();

  fabric.advance(cycle + 1);
  for (int slice = 0; slice < NUM_SLICES; slice++) memory[slice].advance(cycle + 1);
  for (int port = 0; port < NUM_CPU_PORTS; port++) agents[port].advance(cycle + 1);
  drive_fabric();
  drive_memories();
  drive_agents();
  traffic.fill(cycle);
  drive_axi();

  if (cycle - last_progress > cfg.watchdog_cycles) begin
    mkc_tb_error($sformatf("watchdog: nothing moved for %0d cycles", cfg.watchdog_cycles));
    dump_state();
    finish_test();
  end
  if (cycle > cfg.max_cycles) begin
    mkc_tb_error($sformatf("run passed %0d cycles", cfg.max_cycles));
    dump_state();
    finish_test();
  end
  if (mkc_tb_errors >= mkc_tb_error_limit) finish_test();
endfunction

// SAMPLE
function automatic void sample_axi_requests();
  if (axi_awvalid && axi_awready) begin
    board.aw_accepted(aw_current, cycle);
    aw_current.w_ready_cycle = cycle + 1 + aw_current.w_lag;
    b_expected[aw_current.id].push_back(aw_current);
    bursts_open++;
    aw_current    = null;
    last_progress = cycle;
  end
  if (axi_wvalid && axi_wready) begin
    w_beat_index++;
    if (w_beat_index > w_list[0].len) begin
      void'(w_list.pop_front());
      w_beat_index = 0;
    end
    w_driving     = 0;
    last_progress = cycle;
  end
  if (axi_arvalid && axi_arready) begin
    ar_current.addr_cycle = cycle;
    foreach (ar_current.ops[position]) begin
      ar_current.ops[position].version = board.latest(ar_current.ops[position].line_addr).index;
    end
    r_expected[ar_current.id].push_back(ar_current);
    bursts_open++;
    ar_current    = null;
    last_progress = cycle;
  end
endfunction

function automatic void sample_bridge_fabric();
  fabric.bridge_credit_in({fab_rxdat_credit, fab_rxrsp_credit, fab_rxreq_credit});
  if (fab_txreq_rd_valid) fabric.bridge_request(0, fab_txreq_rd, cycle);
  if (fab_txreq_wr_valid) begin
    board.bridge_write_request(fab_txreq_wr, cycle);
    fabric.bridge_request(1, fab_txreq_wr, cycle);
  end
  if (fab_txrsp_valid) begin
    board.bridge_ack(fab_txrsp, cycle);
    fabric.bridge_ack(fab_txrsp, cycle);
  end
  if (fab_txdat_valid) begin
    fabric.bridge_data(fab_txdat, line_data_t'(fab_txdat_data), line_mask_t'(fab_txdat_mask),
                       line_poison_t'(fab_txdat_poison), cycle);
  end
  if (fab_rxrsp_valid) board.bridge_completion(fab_rxrsp, cycle);
  if (fab_txreq_rd_valid || fab_txreq_wr_valid || fab_txrsp_valid || fab_txdat_valid ||
        fab_rxreq_valid || fab_rxrsp_valid || fab_rxdat_valid)
    last_progress = cycle;
endfunction

function automatic void sample_home(int slice);
  mkc_sys_up_t wires;
  if (io_rxreq_rd_valid[slice]) board.home_read_request(slice, io_rxreq_rd[slice]);
  if (io_rxreq_wr_valid[slice]) board.home_write_request(slice, io_rxreq_wr[slice], cycle);
  if (io_rxdat_valid[slice]) begin
    board.home_write_data(slice, io_rxdat[slice], line_data_t'(io_rxdat_data[slice]),
                          line_mask_t'(io_rxdat_mask[slice]), cycle);
  end
  if (io_rxrsp_valid[slice]) board.home_ack(slice, io_rxrsp[slice], cycle);
  wires.req_valid  = io_txreq_valid[slice];
  wires.req        = io_txreq[slice];
  wires.rsp_valid  = io_txrsp_valid[slice];
  wires.rsp        = io_txrsp[slice];
  wires.dat_valid  = io_txdat_valid[slice];
  wires.dat        = io_txdat[slice];
  wires.dat_data   = line_data_t'(io_txdat_data[slice]);
  wires.dat_poison = line_poison_t'(io_txdat_poison[slice]);
  wires.credit     = {io_rxdat_credit[slice], io_rxrsp_credit[slice], io_rxreq_wr_credit[slice],
                        io_rxreq_rd_credit[slice]};
  fabric.home_in(slice, wires, cycle);
  if (wires.dat_valid && int'(wires.dat.tag) >= NUM_WR_TRACKERS) begin
    board.home_read_data(slice, wires.dat, wires.dat_data, wires.dat_poison);
  end
  if (cpu_txreq_valid[slice] != 0 || cpu_txrsp_valid[slice] != 0 || cpu_txdat_valid[slice] != 0 ||
        mem_rvalid[slice] || mem_bvalid[slice])
    last_progress = cycle;
endfunction

function automatic void sample_memory(int slice);
  mkc_sys_mem_in_t port;
  port.awvalid = mem_awvalid[slice];
  port.awid    = int'(mem_awid[slice]);
  port.awaddr  = longint'(mem_awaddr[slice]);
  port.awlen   = int'(mem_awlen[slice]);
  port.awsize  = int'(mem_awsize[slice]);
  port.awburst = int'(mem_awburst[slice]);
  port.wvalid  = mem_wvalid[slice];
  port.wdata   = line_data_t'(mem_wdata[slice]);
  port.wstrb   = line_mask_t'(mem_wstrb[slice]);
  port.wlast   = mem_wlast[slice];
  port.wuser   = line_poison_t'(mem_wuser[slice]);
  port.bready  = mem_bready[slice];
  port.arvalid = mem_arvalid[slice];
  port.arid    = int'(mem_arid[slice]);
  port.araddr  = longint'(mem_araddr[slice]);
  port.arlen   = int'(mem_arlen[slice]);
  port.arsize  = int'(mem_arsize[slice]);
  port.arburst = int'(mem_arburst[slice]);
  port.rready  = mem_rready[slice];
  memory[slice].step(cycle, port);
endfunction

function automatic void sample_agent(int port);
  mkc_sys_cpu_in_t wires[MAX_SLICES];
  for (int slice = 0; slice < MAX_SLICES; slice++) begin
    wires[slice] = '{default: '0};
    if (slice >= NUM_SLICES) continue;
    wires[slice].req_valid  = cpu_txreq_valid[slice][port];
    wires[slice].req        = cpu_txreq[slice][port];
    wires[slice].rsp_valid  = cpu_txrsp_valid[slice][port];
    wires[slice].rsp        = cpu_txrsp[slice][port];
    wires[slice].dat_valid  = cpu_txdat_valid[slice][port];
    wires[slice].dat        = cpu_txdat[slice][port];
    wires[slice].dat_data   = line_data_t'(cpu_txdat_data[slice][port]);
    wires[slice].dat_poison = line_poison_t'(cpu_txdat_poison[slice][port]);
    wires[slice].credit     = {cpu_rxdat_credit[slice][port], cpu_rxrsp_credit[slice][port],
                                 cpu_rxreq_credit[slice][port]};
  end
  agents[port].step(cycle, wires);
endfunction

// Every AW gets one B and every AR its beats, in ID order; read data is a value the line
// held from the AR on, or the error its memory gave.
function automatic void sample_axi_responses();
  if (axi_bvalid && axi_bready) begin
    int id = int'(axi_bid);
    last_progress = cycle;
    if (!b_expected.exists(id) || b_expected[id].size() == 0) begin
      mkc_tb_error($sformatf("B for ID 0x%0h with no write outstanding", id));
    end else begin
      mkc_tb_burst burst = b_expected[id].pop_front();
      if (axi_bresp != 2'd0)
        mkc_tb_error($sformatf("%s answered BRESP %0d", burst.describe(), axi_bresp));
      burst.responded = 1;
      bursts_open--;
      b_count++;
    end
  end
  if (axi_rvalid && axi_rready) begin
    int id = int'(axi_rid);
    last_progress = cycle;
    if (!r_expected.exists(id) || r_expected[id].size() == 0) begin
      mkc_tb_error($sformatf("R beat for ID 0x%0h with no read outstanding", id));
    end else begin
      mkc_tb_burst burst = r_expected[id][0];
      int beat = burst.r_beats_done++;
      mkc_tb_line_op op = burst.ops[burst.beat_op[beat]];
      check_r_beat(burst, op, beat);
      if (beat == op.last_beat) read_line_cycles.push_back(cycle);
      if (axi_rlast != (beat == burst.len))
        mkc_tb_error($sformatf("%s beat %0d RLAST %0d", burst.describe(), beat, axi_rlast));
      if (beat == burst.len) begin
        void'(r_expected[id].pop_front());
        bursts_open--;
        r_burst_count++;
      end
    end
  end
endfunction

function automatic void check_r_beat(mkc_tb_burst burst, mkc_tb_line_op op, int beat);
  mkc_sys_mem_error_e kind = mkc_sys_error_kind(op.line_addr);
  line_poison_t user = line_poison_t'(axi_ruser);
  if (kind != MEM_CLEAN) begin
    line_poison_t expected = (kind == MEM_READ_SLVERR) ? '1 : mkc_sys_error_poison(op.line_addr);
    r_error_beats++;
    if (axi_rresp != 2'd2 || user !== expected) begin
      mkc_tb_error($sformatf(
                   "%s beat %0d on a failing memory line: RRESP %0d RUSER %h, expected 2 %h",
                   burst.describe(),
                   beat,
                   axi_rresp,
                   user,
                   expected
                   ));
    end
    return;
  end
  if (axi_rresp != 2'd0 || user !== '0) begin
    mkc_tb_error($sformatf("%s beat %0d RRESP %0d RUSER %h", burst.describe(), beat, axi_rresp, user
                 ));
    return;
  end
  if (!board.value_since(op.line_addr, line_data_t'(axi_rdata), op.version)) begin
    mkc_tb_error($sformatf(
                 "%s beat %0d returned data line 0x%0h never held from version %0d on",
                 burst.describe(),
                 beat,
                 op.line_addr,
                 op.version
                 ));
  end
endfunction

// Every port of every home hands out its first credit by cycle SF_SETS/4 + 16.
function automatic void check_first_credits();
  string channels[4] = '{"read lane", "write lane", "response", "data"};
  string cpu_channels[3] = '{"request", "response", "data"};
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    string missing = "";
    for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++) begin
      if (fabric.home_credits_seen[slice][channel] == 0)
        missing = {missing, " ", channels[channel]};
    end
    if (missing != "")
      mkc_tb_error($sformatf(
                   "home %0d handed out no I/O port credit by cycle %0d on:%s",
                   slice,
                   SF_SETS / 4 + 16,
                   missing
                   ));
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      missing = "";
      for (int channel = 0; channel < 3; channel++) begin
        if (agents[port].home_credits_seen[slice][channel] == 0)
          missing = {missing, " ", cpu_channels[channel]};
      end
      if (missing != "")
        mkc_tb_error($sformatf(
                     "home %0d handed out no CPU port %0d credit by cycle %0d on:%s",
                     slice,
                     port,
                     SF_SETS / 4 + 16,
                     missing
                     ));
    end
  end
endfunction

// DRIVE
function automatic void drive_fabric();
  fab_txreq_rd_credit <= fabric.bridge_credit_wire[0];
  fab_txreq_wr_credit <= fabric.bridge_credit_wire[1];
  fab_txrsp_credit    <= fabric.bridge_credit_wire[2];
  fab_txdat_credit    <= fabric.bridge_credit_wire[3];
  fab_rxreq_valid     <= fabric.up_valid[0];
  fab_rxrsp_valid     <= fabric.up_valid[1];
  fab_rxdat_valid     <= fabric.up_valid[2];
  if (fabric.up_valid[0]) fab_rxreq <= fabric.up_message[0].rxreq;
  if (fabric.up_valid[1]) fab_rxrsp <= fabric.up_message[1].rxrsp;
  if (fabric.up_valid[2]) begin
    fab_rxdat        <= fabric.up_message[2].rdat;
    fab_rxdat_data   <= fabric.up_message[2].data[DATA_WIDTH-1:0];
    fab_rxdat_poison <= fabric.up_message[2].poison[POISON_W-1:0];
  end
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    io_rxreq_rd_valid[slice] <= fabric.down[slice].req_rd_valid;
    io_rxreq_rd[slice]       <= fabric.down[slice].req_rd;
    io_rxreq_wr_valid[slice] <= fabric.down[slice].req_wr_valid;
    io_rxreq_wr[slice]       <= fabric.down[slice].req_wr;
    io_rxrsp_valid[slice]    <= fabric.down[slice].ack_valid;
    io_rxrsp[slice]          <= fabric.down[slice].ack;
    io_rxdat_valid[slice]    <= fabric.down[slice].dat_valid;
    io_rxdat[slice]          <= fabric.down[slice].dat;
    io_rxdat_data[slice]     <= fabric.down[slice].dat_data[DATA_WIDTH-1:0];
    io_rxdat_mask[slice]     <= fabric.down[slice].dat_mask[STRB_W-1:0];
    io_rxdat_poison[slice]   <= fabric.down[slice].dat_poison[POISON_W-1:0];
    io_txreq_credit[slice]   <= fabric.down[slice].credit[0];
    io_txrsp_credit[slice]   <= fabric.down[slice].credit[1];
    io_txdat_credit[slice]   <= fabric.down[slice].credit[2];
  end
endfunction

function automatic void drive_memories();
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    mkc_sys_mem_out_t out = memory[slice].out;
    mem_awready[slice] <= out.awready;
    mem_wready[slice]  <= out.wready;
    mem_arready[slice] <= out.arready;
    mem_bvalid[slice]  <= out.bvalid;
    mem_bid[slice]     <= MEM_ID_W'(out.bid);
    mem_bresp[slice]   <= 2'(out.bresp);
    mem_rvalid[slice]  <= out.rvalid;
    mem_rid[slice]     <= MEM_ID_W'(out.rid);
    mem_rdata[slice]   <= out.rdata[DATA_WIDTH-1:0];
    mem_rresp[slice]   <= 2'(out.rresp);
    mem_rlast[slice]   <= out.rlast;
    mem_ruser[slice]   <= out.ruser[POISON_W-1:0];
  end
endfunction

function automatic void drive_agents();
  for (int slice = 0; slice < NUM_SLICES; slice++) begin
    logic [NUM_CPU_PORTS-1:0] req_valid;
    logic [NUM_CPU_PORTS-1:0] rsp_valid;
    logic [NUM_CPU_PORTS-1:0] dat_valid;
    logic [NUM_CPU_PORTS-1:0] req_credit;
    logic [NUM_CPU_PORTS-1:0] rsp_credit;
    logic [NUM_CPU_PORTS-1:0] dat_credit;
    for (int port = 0; port < NUM_CPU_PORTS; port++) begin
      mkc_sys_cpu_out_t out = agents[port].out[slice];
      req_valid[port]  = out.req_valid;
      rsp_valid[port]  = out.rsp_valid;
      dat_valid[port]  = out.dat_valid;
      req_credit[port] = out.credit[0];
      rsp_credit[port] = out.credit[1];
      dat_credit[port] = out.credit[2];
      cpu_rxreq[slice][port]        <= out.req;
      cpu_rxrsp[slice][port]        <= out.rsp;
      cpu_rxdat[slice][port]        <= out.dat;
      cpu_rxdat_data[slice][port]   <= out.dat_data[DATA_WIDTH-1:0];
      cpu_rxdat_poison[slice][port] <= out.dat_poison[POISON_W-1:0];
    end
    cpu_rxreq_valid[slice]  <= req_valid;
    cpu_rxrsp_valid[slice]  <= rsp_valid;
    cpu_rxdat_valid[slice]  <= dat_valid;
    cpu_txreq_credit[slice] <= req_credit;
    cpu_txrsp_credit[slice] <= rsp_credit;
    cpu_txdat_credit[slice] <= dat_credit;
  end
endfunction

// AXI MASTER
function automatic void drive_axi();
  if (aw_current == null && traffic.aw_queue.size() > 0 && mkc_tb_percent(
          cfg.aw_valid_percent
      )) begin
    aw_current = traffic.aw_queue.pop_front();
    aw_current.w_ready_cycle = NEVER;
    w_list.push_back(aw_current);
  end
  axi_awvalid <= (aw_current != null);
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

// FLOW
task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic start_up();
  wait_cycles(mkc_tb_range(3, 10));
  release_request = 1;
  while (!rst_n) @(posedge clk);
  wait_cycles(4);
endtask

function automatic bit agents_idle();
  foreach (agents[port]) if (!agents[port].idle()) return 0;
  return 1;
endfunction

function automatic bit memories_idle();
  foreach (memory[slice]) if (!memory[slice].idle()) return 0;
  return 1;
endfunction

task automatic wait_bridge_done();
  forever begin
    @(posedge clk);
    if (test_done) return;
    if (traffic.done() && aw_current == null && ar_current == null && w_list.size() == 0 &&
          bursts_open == 0)
      break;
  end
endtask

// Waits until every accepted burst is answered and every model is idle.
task automatic wait_quiet();
  forever begin
    @(posedge clk);
    if (test_done) return;
    if (traffic.done() && aw_current == null && ar_current == null && w_list.size() == 0 &&
          bursts_open == 0 && fabric.idle() && agents_idle() && memories_idle())
      break;
  end
  wait_cycles(200);
endtask

function automatic void dump_state();
  mkc_tb_note($sformatf(
              "bursts open %0d, B %0d, R bursts %0d, lines committed %0d",
              bursts_open,
              b_count,
              r_burst_count,
              board.lines_committed
              ));
  foreach (b_expected[id])
  if (b_expected[id].size() > 0)
    mkc_tb_note($sformatf("  waiting B: %s", b_expected[id][0].describe()));
  foreach (r_expected[id])
  if (r_expected[id].size() > 0)
    mkc_tb_note($sformatf(
                "  waiting R: %s (%0d beats in)",
                r_expected[id][0].describe(),
                r_expected[id][0].r_beats_done
                ));
  fabric.dump_state();
  foreach (agents[port]) agents[port].dump_state();
  foreach (memory[slice]) begin
    if (!memory[slice].idle())
      mkc_tb_note($sformatf(
                  "memory %0d busy: %0d B and %0d R pending",
                  slice,
                  memory[slice].b_pending.size(),
                  memory[slice].r_pending.size()
                  ));
  end
endfunction

// Memory ends as the latest value of every line no cache holds dirty.
function automatic void check_final_memory();
  int checked = 0;
  foreach (board.versions[line]) begin
    bit dirty = 0;
    int slice = mkc_tb_slice(line, NUM_SLICES);
    foreach (agents[port]) if (agents[port].state_of(line) == LINE_UD) dirty = 1;
    if (dirty) continue;
    checked++;
    if (memory[slice].read_line(line) !== board.latest(line).data) begin
      mkc_tb_error($sformatf(
                   "memory of line 0x%0h ends as\n  %h\n  expected %h",
                   line,
                   memory[slice].read_line(
                       line
                   ),
                   board.latest(
                       line
                   ).data
                   ));
    end
  end
  mkc_tb_note($sformatf("final memory: %0d lines checked", checked));
endfunction

function automatic void final_checks();
  board.final_check();
  foreach (b_expected[id])
  if (b_expected[id].size() > 0)
    mkc_tb_error($sformatf("%s never got its B", b_expected[id][0].describe()));
  foreach (r_expected[id])
  if (r_expected[id].size() > 0)
    mkc_tb_error($sformatf("%s never got all its R beats", r_expected[id][0].describe()));
  check_final_memory();
endfunction

function automatic real steady_rate(input longint cycles[$]);
  int first = cycles.size() / 10;
  int last  = cycles.size() * 9 / 10;
  if (last <= first || cycles[last] == cycles[first]) return 0.0;
  return real'(last - first) / real'(cycles[last] - cycles[first]);
endfunction

function automatic void report_rate(input string name, input longint cycles[$], input real target);
  real rate = steady_rate(cycles);
  $display("RESULT %s %0.3f", name, rate);
  rate_printed = 1;
  if (rate < target)
    mkc_tb_error($sformatf(
                 "%s reached %0.3f lines per cycle over %0d lines, target %0.2f",
                 name,
                 rate,
                 cycles.size(),
                 target
                 ));
endfunction

function automatic void finish_test();
  int snoops = 0;
  int stores = 0;
  if (test_done) return;
  test_done = 1;

  // a run cut short still reports its figure so far
  if (rate_name != "" && !rate_printed) begin
    real rate = rate_on_reads ? steady_rate(read_line_cycles) : steady_rate(board.commit_cycles);
    $display("RESULT %s %0.3f", rate_name, rate);
  end
  foreach (agents[port]) begin
    snoops += agents[port].snoops;
    stores += agents[port].stores;
  end
  $display(
      "SUMMARY: cycles %0d, B %0d, R bursts %0d, lines committed %0d aborted %0d, home read flits %0d, CPU snoops %0d stores %0d, flags seen %0d, data checked %0d",
      cycle, b_count, r_burst_count, board.lines_committed, board.lines_aborted,
      board.read_flits_checked, snoops, stores, agents[NUM_CPU_PORTS-1].flags_seen,
      agents[NUM_CPU_PORTS-1].deps_checked);
  if (mkc_tb_errors == 0) $display("TEST PASSED %s", cfg.test);
  else $display("TEST FAILED: %s (%0d errors)", mkc_tb_first_error, mkc_tb_errors);
  $finish;
endfunction
