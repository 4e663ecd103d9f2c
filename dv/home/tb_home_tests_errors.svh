function automatic void configure_error_test();
  if (is_error_test(cfg.test)) directed_only();
endfunction

function automatic bit is_error_test(string name);
  return name inside {"mem_errors", "poison", "protocol_errors", "h4_timeouts", "regs_access",
                      "irq_mask", "snoop_data_nonowner", "error_burst", "unique_error_unlist",
                      "unique_timeout_unlist"};
endfunction

task automatic run_error_test();
  case (cfg.test)
    "mem_errors":      test_mem_errors();
    "poison":          test_poison();
    "protocol_errors": test_protocol_errors();
    "h4_timeouts":     test_h4_timeouts();
    "regs_access":     test_regs_access();
    "irq_mask":        test_irq_mask();
    "snoop_data_nonowner":   test_snoop_data_nonowner();
    "error_burst":           test_error_burst();
    "unique_error_unlist":   test_unique_error_unlist();
    "unique_timeout_unlist": test_unique_timeout_unlist();
    default: ;
  endcase
  wait_idle();
  drain_log();
  check_counters();
endtask

// Polls irq for the given number of cycles after a failing response at the port.
task automatic expect_irq(string cause);
  for (int waited = 0; waited <= IRQ_LIMIT; waited++) begin
    if (irq) return;
    @(posedge clk);
  end
  mkc_hn_tb_error($sformatf("irq not high within %0d cycles of %s", IRQ_LIMIT, cause));
endtask

task automatic clear_interrupts();
  apb_write(REG_INT_CLEAR, 32'hFFFF);
endtask

// MEMORY ERRORS
// A failing read beat gives its flit data error (SLVERR) or non-data error (DECERR), and a
// failing B reaches a WriteBack's completion. A bridge write's failing B is only logged.
task automatic test_mem_errors();
  int               other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint           line_a = known_line(20, 0);
  longint           line_b = known_line(21, 0);
  longint           line_c = known_line(22, 0);
  longint           line_d = known_line(23, 0);
  mkc_hn_tb_chi_txn txn;
  mkc_hn_tb_io_txn  io_txn;

  memory.force_read(line_a, 2);
  read_line_at(0, line_a, CHI_READ_SHARED);
  expect_irq("a memory read with SLVERR");
  expect_true(agents[0].state_of(line_a) != CACHE_I, "a data error answer did not grant the line");
  read_line_at(0, line_a, CHI_EVICT);
  clear_interrupts();

  memory.force_read(line_b, 3);
  read_line_at(other, line_b, CHI_READ_UNIQUE);
  expect_irq("a memory read with DECERR");
  expect_state(other, line_b, CACHE_I, "a non-data error answer");
  clear_interrupts();

  memory.force_read(line_c, 2);
  io_txn = bridge.read_line(line_c, FAB_RD_SNAPSHOT);
  wait_io(io_txn);
  foreach (io_txn.row_status[row]) begin
    if (row < cfg.rows_per_line) begin
      expect_true(io_txn.row_status[row] == int'(FAB_DATA_ERR),
                  "a bridge read over SLVERR did not carry data error");
    end
  end
  clear_interrupts();

  read_line_at(0, line_d, CHI_READ_UNIQUE);
  agents[0].store(cycle, line_d);
  memory.force_write(line_d, 2);
  txn = agents[0].request(line_d, CHI_WRITE_BACK);
  wait_chi(0, txn);
  expect_irq("a memory write with SLVERR");
  clear_interrupts();

  memory.force_write(line_d, 3);
  io_txn = bridge.write_line(line_d, FAB_WR_FULL, mkc_hn_random_line(), '1);
  io_txn.force_commit = 1;
  wait_io(io_txn);
  wait_cycles(100);
  expect_true(irq, "irq low after a bridge write's DECERR");
  clear_interrupts();
endtask

// POISON
// Poison is stored and forwarded per 8 bytes and counted, and it is never an error.
task automatic test_poison();
  longint          line_a = known_line(24, 0);
  longint          line_b = known_line(25, 0);
  longint          line_c = known_line(26, 0);
  mkc_hn_tb_io_txn txn;

  memory.force_read(line_a, 0, 8'h81);
  read_line_at(0, line_a, CHI_READ_SHARED);
  txn = bridge.read_line(line_a, FAB_RD_SNAPSHOT);
  wait_io(txn);

  txn = bridge.write_line(line_b, FAB_WR_FULL, mkc_hn_random_line(), '1);
  txn.poison       = 8'h24;
  txn.force_commit = 1;
  wait_io(txn);
  txn = bridge.read_line(line_b, FAB_RD_NOSNOOP);
  wait_io(txn);
  expect_true(txn.rpoison == 8'h24, $sformatf(
              "poison 0x%02h read back as 0x%02h", 8'h24, txn.rpoison));

  read_line_at(0, line_c, CHI_READ_UNIQUE);
  agents[0].store(cycle, line_c);
  agents[0].cache[line_c].poison = 8'h10;
  read_line_at(0, line_c, CHI_WRITE_BACK);
  txn = bridge.read_line(line_c, FAB_RD_SNAPSHOT);
  wait_io(txn);
  expect_true(!irq, "poison raised irq");
endtask

// UNEXPECTED MESSAGES
// Each is dropped, its credit returned, and logged as ERR_PROTOCOL with its port.
task automatic test_protocol_errors();
  int     other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint line = known_line(27, 0);
  bridge.inject_ack(5, 1);
  wait_cycles(20);
  bridge.inject_flit(6, 0);
  wait_cycles(20);
  agents[0].inject_response(CHI_SNOOP_RESP, 3, 0);
  wait_cycles(20);
  agents[other].inject_response(CHI_COMP_ACK, 7, 0);
  wait_cycles(20);
  agents[0].inject_flit(CHI_SNOOP_DATA, 3, 0);
  wait_cycles(20);
  memory.inject_b(9'h005);
  wait_cycles(40);
  expect_irq("unexpected messages");
  drain_log();

  // The ports go on as before.
  read_line_at(0, line, CHI_READ_SHARED);
  begin
    mkc_hn_tb_io_txn txn = bridge.read_line(line, FAB_RD_SNAPSHOT);
    wait_io(txn);
  end
endtask

// H4. Missing responses time out, the requester is answered or not as its phase says, and
// the tracker keeps its line until the late response arrives. Every tag is then reused.
task automatic test_h4_timeouts();
  int               other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint           line_a = known_line(28, 0);
  longint           line_b = known_line(29, 0);
  longint           line_c = known_line(30, 0);
  mkc_hn_tb_io_txn  io_txn;
  mkc_hn_tb_chi_txn txn;
  mkc_hn_tb_chi_txn snooper;
  int               writes;
  int               bound = timeout_bound(1);
  set_timeouts(1, 1, 0);

  // missing B after a commit: logged fatal, nothing sent to the bridge
  memory.hold_line(line_a);
  monitor.ref_model.expect_events(EV_MEM_TIMEOUT, 1);
  io_txn = bridge.write_line(line_a, FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 0, 3);
  io_txn.force_commit = 1;
  wait_io(io_txn);
  wait_cycles(bound);
  expect_true(irq_fatal, "irq_fatal low after a missing B");
  memory.release_line(line_a);
  writes = memory.aw_count + 1;
  io_txn = bridge.write_line(line_b, FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 0, 3);
  io_txn.force_commit = 1;
  wait_io(io_txn);
  clear_interrupts();

  // A B held on line_b would hold the line, and the read below behind it, for good.
  while ((memory.aw_count < writes || !memory.idle()) && !test_done) @(posedge clk);

  // missing R: the requester gets a non-data error
  memory.hold_line(line_b);
  monitor.ref_model.expect_events(EV_MEM_TIMEOUT, 1);
  txn = agents[0].request(line_b, CHI_READ_SHARED);
  wait_cycles(bound);
  expect_true(irq_fatal, "irq_fatal low after a missing R");
  wait_chi(0, txn);
  expect_state(0, line_b, CACHE_I, "a read answered after a memory timeout");
  memory.release_line(line_b);
  read_line_at(0, line_c, CHI_READ_SHARED);
  clear_interrupts();

  // missing snoop response: the requester gets a non-data error, the line waits for the
  // late response
  if (NUM_CPU_PORTS > 1) begin
    read_line_at(other, line_c, CHI_READ_UNIQUE);
    agents[other].snoops_held = 1;
    monitor.ref_model.expect_events(EV_SNP_TIMEOUT, 1);
    snooper = agents[0].request(line_c, CHI_READ_UNIQUE);
    wait_cycles(bound);
    expect_true(irq_fatal, "irq_fatal low after a missing snoop response");
    agents[other].stale_listing[line_c] = 1;
    agents[other].snoops_held = 0;
    wait_chi(0, snooper);
    read_line_at(0, line_c, CHI_READ_SHARED);
  end
  clear_interrupts();

  // missing write data: only logged, the write goes on once its data arrives
  set_timeouts(1, 1, 1);
  bridge.data_held = 1;
  monitor.ref_model.expect_events(EV_REQ_TIMEOUT, 1);
  io_txn = bridge.write_line(line_a, FAB_WR_FULL, mkc_hn_random_line(), '1);
  while (!io_txn.granted && !test_done) @(posedge clk);
  wait_cycles(bound);
  expect_true(irq, "irq low after missing write data");
  expect_true(!irq_fatal, "missing write data raised irq_fatal");
  bridge.data_held = 0;
  wait_io(io_txn);
  clear_interrupts();
  set_timeouts(64, 64, 256);
endtask

// REGISTERS
task automatic test_regs_access();
  logic [31:0] value;
  bit          slverr;
  expect_read(REG_ID, 32'h4D4B_4801, "ID");
  expect_read(REG_PARAM0, {
              4'(NUM_CPU_PORTS),
              4'(EVICT_TRACKERS),
              8'(IO_WRITE_TAGS),
              8'(IO_WRITE_TRACKERS),
              8'(HOME_TRACKERS)
              }, "PARAM0");
  expect_read(REG_PARAM1, {1'b0, 3'(cfg.slice_id), 4'(NUM_SLICES), 3'b0, 5'(SF_WAYS), 16'(SF_SETS)},
              "PARAM1");
  expect_read(REG_PARAM2, {8'd9, 8'd48, 16'(DATA_WIDTH)}, "PARAM2");
  expect_read(REG_INT_MASK, 32'h0000_0F00, "INT_MASK");
  expect_read(REG_SNOOP_TIMEOUT, 32'd64, "SNOOP_TIMEOUT");
  expect_read(REG_MEM_TIMEOUT, 32'd64, "MEM_TIMEOUT");
  expect_read(REG_REQ_TIMEOUT, 32'd256, "REQ_TIMEOUT");

  // undefined, misaligned, read-only and write-only
  apb_read('h03C, value, slverr);
  expect_true(slverr && value == 0, "read of an undefined address");
  apb_read(REG_ID + 2, value, slverr);
  expect_true(slverr && value == 0, "misaligned read");
  begin
    longint access_cycle;
    apb_access(1, REG_ID, 32'h1234_5678, 4'hF, value, slverr, access_cycle);
    expect_true(slverr, "write to ID without PSLVERR");
  end
  expect_read(REG_ID, 32'h4D4B_4801, "ID after a refused write");
  expect_read(REG_INT_CLEAR, 32'h0, "INT_CLEAR reads zero");

  // byte strobes of a read-write register
  begin
    logic [31:0] rdata;
    longint      access_cycle;
    apb_access(1, REG_SNOOP_TIMEOUT, 32'h0000_1234, 4'h1, rdata, slverr, access_cycle);
  end
  expect_read(REG_SNOOP_TIMEOUT, 32'h0000_0034, "SNOOP_TIMEOUT after a byte write");
  apb_write(REG_SNOOP_TIMEOUT, 32'd64);
endtask

// irq follows the unmasked status bits, one cycle after they change.
task automatic test_irq_mask();
  longint line = known_line(31, 0);
  apb_write(REG_INT_MASK, 32'h0000_0F01);
  memory.force_read(line, 2);
  read_line_at(0, line, CHI_READ_SHARED);
  wait_cycles(IRQ_LIMIT + 4);
  expect_true(!irq, "irq high for a masked status bit");
  apb_write(REG_INT_MASK, 32'h0000_0F00);
  wait_cycles(2);
  expect_true(irq, "irq low once the status bit is unmasked");
  clear_interrupts();
  wait_cycles(2);
  expect_true(!irq, "irq high after INT_CLEAR");
  read_line_at(0, line, CHI_EVICT);
endtask

// LOG AND COUNTER READS
task automatic read_counter(mkc_hn_ref_event_e kind, output logic [31:0] value);
  bit slverr;
  apb_polling = 1;
  apb_read(REG_COUNTER + 4 * int'(kind), value, slverr);
  apb_polling = 0;
endtask

// Pops every record and counts them by type. The model matches them unless the test
// checks the order itself.
task automatic pop_records(bit to_model, output int popped[EVENT_TYPES], output int ports[$]);
  logic [31:0] status;
  logic [31:0] head[4];
  bit          slverr;
  foreach (popped[kind]) popped[kind] = 0;
  ports.delete();
  apb_polling = 1;
  for (int record_index = 0; record_index < 64; record_index++) begin
    mkc_hn_ref_record record = new();
    apb_read(REG_LOG_STATUS, status, slverr);
    if (!status[0]) break;
    for (int word = 0; word < 4; word++) apb_read(REG_LOG_HEAD0 + 4 * word, head[word], slverr);
    record.kind       = int'(head[0][3:0]);
    record.port       = int'(head[0][11:8]);
    record.tag_valid  = head[0][16];
    record.tag        = int'(head[0][31:24]);
    record.line_valid = head[0][18];
    record.line       = longint'({head[2][9:0], head[1]});
    if (record.kind < EVENT_TYPES) popped[record.kind]++;
    ports.push_back(record.port);
    if (to_model) monitor.ref_model.log_record(record);
    apb_write(REG_LOG_POP, 32'h0);
  end
  apb_polling = 0;
endtask

// SNOOP DATA FROM A NON-OWNER
// Agents 0 and 1 hold a line in S and agent 2 reads it unique. Agent 0 answers its SnpUnique
// with data set and sends a flit after the response, which counts as a response without
// data: one ERR_PROTOCOL record, the flit dropped, agent 2 served from memory.
task automatic test_snoop_data_nonowner();
  longint      line = known_line(32, 0);
  logic [31:0] counter_before;
  logic [31:0] counter_after;
  int          popped[EVENT_TYPES];
  int          ports[$];
  read_line_at(0, line, CHI_READ_SHARED);
  read_line_at(1, line, CHI_READ_SHARED);
  expect_state(0, line, CACHE_S, "ReadShared of a line agent 0 holds");
  expect_state(1, line, CACHE_S, "ReadShared of a line agent 0 holds");
  wait_cycles(20);
  read_counter(EV_PROTOCOL, counter_before);

  agents[0].false_snoop_data = 1;
  read_line_at(2, line, CHI_READ_UNIQUE);
  expect_true(agents[0].false_snoop_data == 0, "agent 0 got no snoop from the ReadUnique");
  expect_state(2, line, CACHE_UC, "ReadUnique over two agents in S");
  expect_true(agents[2].state_of(line) == CACHE_I ||
              agents[2].cache[line].data == memory.read_line(line),
              "the ReadUnique got other data than memory holds");
  wait_idle();
  wait_cycles(100);
  read_counter(EV_PROTOCOL, counter_after);
  pop_records(1, popped, ports);
  expect_true(counter_after - counter_before == 1, $sformatf(
              "COUNTER[4] grew by %0d for one snoop response with data from a non-owner",
              counter_after - counter_before));
  expect_true(popped[EV_PROTOCOL] == 1, $sformatf(
              "%0d ERR_PROTOCOL records for one snoop response with data from a non-owner",
              popped[EV_PROTOCOL]));
  foreach (ports[index]) begin
    expect_true(ports[index] == 0, $sformatf("record for port %0d, expected port 0", ports[index]));
  end
endtask

// ERROR BURST
// In each of m consecutive cycles every input channel carries one unexpected message: 16
// ERR_PROTOCOL events a cycle. Every status bit must be set 16 cycles after its message, so
// an INT_CLEAR about 20 cycles after the last one leaves INT_STATUS 0 and irq low. The
// counter has no latency bound and is read once the home is quiet.
localparam int BURST_CHANNELS = 16;
localparam int BURST_CLEAR_DELAY = 20;  // cycles from the last message to INT_CLEAR

task automatic test_error_burst();
  if (NUM_CPU_PORTS != 4) return;
  apb_write(REG_INT_MASK, 32'h0);
  for (int length = 1; length <= 6 && !test_done; length++) error_burst_round(length);
endtask

// Every credit of the 16 input channels is back with its sender.
function automatic bit rx_credits_full();
  if (bridge.lane_credit[0].held != HOME_RX_CREDITS || bridge.lane_credit[1].held != HOME_RX_CREDITS)
    return 0;
  if (bridge.rsp_credit.held != HOME_RX_CREDITS || bridge.dat_credit.held != HOME_RX_CREDITS)
    return 0;
  foreach (agents[port]) begin
    if (agents[port].req_credit.held != HOME_RX_CREDITS) return 0;
    if (agents[port].rsp_credit.held != HOME_RX_CREDITS) return 0;
    if (agents[port].dat_credit.held != HOME_RX_CREDITS) return 0;
  end
  return 1;
endfunction

task automatic wait_rx_credits(string name);
  for (int waited = 0; !rx_credits_full() && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: the home did not return every rx credit", name));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic error_burst_round(int length);
  logic [31:0]     counter_before;
  logic [31:0]     counter_after;
  logic [31:0]     lost_before;
  logic [31:0]     lost_after;
  logic [31:0]     status;
  bit              slverr;
  longint          first_cycle = -1;
  longint          last_cycle = -1;
  longint          clear_cycle;
  int              messages = 0;
  int              popped[EVENT_TYPES];
  int              ports[$];
  mkc_hn_tb_io_txn requests[$];
  for (int waited = 0; !rx_credits_full() && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error("the home did not hand out every rx credit before the burst");
      return;
    end
    @(posedge clk);
  end
  read_counter(EV_PROTOCOL, counter_before);
  apb_read(REG_LOG_OVERFLOW, lost_before, slverr);

  // every message queued in one step, so every channel starts in the same cycle
  for (int step = 0; step < length; step++) begin
    foreach (agents[port]) begin
      agents[port].inject_request(5 + step % 3, step, known_line(35, step));
      agents[port].inject_response(CHI_SNOOP_RESP, step, 0);
      agents[port].inject_flit(CHI_SNOOP_DATA, step, 0);
    end
    bridge.inject_ack(step, 1);
    bridge.inject_flit(step, 0);
    requests.push_back(bridge.read_line(known_line(36, step), mkc_fab_op_e'(5 + step % 3),
                                        IO_WRITE_TAGS + step));
    requests.push_back(bridge.write_line(known_line(37, step), FAB_WR_FULL, mkc_hn_random_line(),
                                         '1, 0, 0, IO_WRITE_TAGS + 8 + step));
  end

  // the burst as it crosses the ports
  for (int waited = 0; waited < 200 && (last_cycle < 0 || edge_count - last_cycle < 4); waited++) begin
    int count;
    @(posedge clk);
    count = $countones(cpu_rxreq_valid) + $countones(cpu_rxrsp_valid) +
        $countones(cpu_rxdat_valid) + int'(io_rxreq_rd_valid) + int'(io_rxreq_wr_valid) +
        int'(io_rxrsp_valid) + int'(io_rxdat_valid);
    if (count > 0) begin
      if (first_cycle < 0) first_cycle = edge_count;
      last_cycle = edge_count;
      messages += count;
      if (count != BURST_CHANNELS) begin
        mkc_hn_tb_error($sformatf(
                        "burst of %0d cycles: %0d messages in one cycle, expected %0d (cpu %b %b %b, io %b%b%b%b)",
                        length, count, BURST_CHANNELS, cpu_rxreq_valid, cpu_rxrsp_valid,
                        cpu_rxdat_valid, io_rxreq_rd_valid, io_rxreq_wr_valid, io_rxrsp_valid,
                        io_rxdat_valid));
      end
    end
  end
  if (messages != BURST_CHANNELS * length || last_cycle - first_cycle != length - 1) begin
    mkc_hn_tb_error($sformatf("burst of %0d cycles: %0d messages over cycles %0d to %0d",
                              length, messages, first_cycle, last_cycle));
  end

  // The bridge keeps a request the home drops, so the test forgets its own.
  foreach (requests[index]) begin
    mkc_hn_tb_io_txn txn = requests[index];
    bridge.txns.delete(txn.tag);
    bridge.line_busy.delete(txn.line);
    if (txn.is_write) begin
      mkc_hn_tb_io_txn kept[$];
      foreach (bridge.stream_writes[txn.stream][position]) begin
        if (bridge.stream_writes[txn.stream][position] != txn) begin
          kept.push_back(bridge.stream_writes[txn.stream][position]);
        end
      end
      bridge.stream_writes[txn.stream] = kept;
    end
  end

  // INT_CLEAR takes effect in its access cycle, three edges after the call.
  wait_until_cycle(last_cycle + BURST_CLEAR_DELAY - 3);
  begin
    logic [31:0] rdata;
    apb_access(1, REG_INT_CLEAR, 32'hFFFF, 4'hF, rdata, slverr, clear_cycle);
  end
  wait_cycles(2);
  expect_true(!irq, $sformatf(
              "burst of %0d cycles: irq high 2 cycles after INT_CLEAR, %0d cycles after the last message",
              length, clear_cycle - last_cycle));
  apb_read(REG_INT_STATUS, status, slverr);
  expect_true(status == 0, $sformatf(
              "burst of %0d cycles: INT_STATUS 0x%08h after INT_CLEAR %0d cycles after the last message",
              length, status, clear_cycle - last_cycle));
  for (int waited = 0; waited < 64; waited++) begin
    @(posedge clk);
    if (irq) begin
      mkc_hn_tb_error($sformatf("burst of %0d cycles: irq high %0d cycles after INT_CLEAR",
                                length, edge_count - clear_cycle));
      break;
    end
  end

  // every event counted once the home is quiet, and logged or lost
  wait_cycles(200);
  read_counter(EV_PROTOCOL, counter_after);
  apb_read(REG_LOG_OVERFLOW, lost_after, slverr);
  pop_records(0, popped, ports);
  expect_true(counter_after - counter_before == BURST_CHANNELS * length, $sformatf(
              "burst of %0d cycles: COUNTER[4] grew by %0d, expected %0d",
              length, counter_after - counter_before, BURST_CHANNELS * length));
  expect_true(popped[EV_PROTOCOL] + (lost_after - lost_before) == BURST_CHANNELS * length,
              $sformatf("burst of %0d cycles: %0d records popped and %0d lost, expected %0d in all",
                        length, popped[EV_PROTOCOL], lost_after - lost_before,
                        BURST_CHANNELS * length));
  foreach (popped[kind]) begin
    if (kind != EV_PROTOCOL && popped[kind] != 0) begin
      mkc_hn_tb_error($sformatf("burst of %0d cycles: %0d records of type %0d", length,
                                popped[kind], kind));
    end
  end
  foreach (ports[index]) begin
    expect_true(ports[index] < NUM_CPU_PORTS || ports[index] == IO_PORT, $sformatf(
                "burst of %0d cycles: ERR_PROTOCOL record for port %0d", length, ports[index]));
  end
  apb_write(REG_INT_CLEAR, 32'hFFFF);
endtask

// NON-DATA ERROR OF A READUNIQUE FROM S
// Agents 2 and 1 hold a line in S. Agent 1's ReadUnique is answered with non-data error, so
// it drops its copy and the filter must not list it: agent 3's ReadUnique snoops no one.
task automatic test_unique_error_unlist();
  longint line = known_line(33, 0);
  int     snoops;
  read_line_at(2, line, CHI_READ_SHARED);
  read_line_at(1, line, CHI_READ_SHARED);
  expect_state(2, line, CACHE_S, "ReadShared of a line agent 2 holds");
  expect_state(1, line, CACHE_S, "ReadShared of a line agent 2 holds");
  memory.force_read(line, 3);
  read_line_at(1, line, CHI_READ_UNIQUE);
  expect_state(1, line, CACHE_I, "a ReadUnique from S answered with non-data error");
  expect_state(2, line, CACHE_I, "SnpUnique by a ReadUnique");
  expect_irq("a memory read with DECERR");
  clear_interrupts();

  snoops = agents[1].snoops_seen[CHI_SNP_UNIQUE];
  read_line_at(3, line, CHI_READ_UNIQUE);
  expect_true(agents[1].snoops_seen[CHI_SNP_UNIQUE] == snoops,
              "agent 1 was snooped after a non-data error answer to its ReadUnique");
  expect_state(3, line, CACHE_UC, "ReadUnique after a failed ReadUnique");
endtask

// The same with the SnpUnique to agent 2 timing out instead of the memory read failing.
// Agent 2 stays listed as it was, so the home may snoop it again.
task automatic test_unique_timeout_unlist();
  longint           line = known_line(34, 0);
  int               snoops;
  mkc_hn_tb_chi_txn txn;
  read_line_at(2, line, CHI_READ_SHARED);
  read_line_at(1, line, CHI_READ_SHARED);
  expect_state(2, line, CACHE_S, "ReadShared of a line agent 2 holds");
  expect_state(1, line, CACHE_S, "ReadShared of a line agent 2 holds");
  set_timeouts(1, 64, 256);
  agents[2].snoops_held = 1;
  monitor.ref_model.expect_events(EV_SNP_TIMEOUT, 1);
  txn = agents[1].request(line, CHI_READ_UNIQUE);
  wait_chi(1, txn);
  expect_state(1, line, CACHE_I, "a ReadUnique from S after a snoop timeout");
  expect_true(irq_fatal, "irq_fatal low after a missing snoop response");
  agents[2].stale_listing[line] = 1;
  agents[2].snoops_held = 0;
  wait_cycles(50);
  clear_interrupts();

  snoops = agents[1].snoops_seen[CHI_SNP_UNIQUE];
  read_line_at(3, line, CHI_READ_UNIQUE);
  expect_true(agents[1].snoops_seen[CHI_SNP_UNIQUE] == snoops,
              "agent 1 was snooped after a snoop timeout answered its ReadUnique");
  expect_state(3, line, CACHE_UC, "ReadUnique after a failed ReadUnique");
  set_timeouts(64, 64, 256);
endtask
