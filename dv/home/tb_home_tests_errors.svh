function automatic void configure_error_test();
  if (is_error_test(cfg.test)) directed_only();
endfunction

function automatic bit is_error_test(string name);
  return name inside {"mem_errors", "poison", "protocol_errors", "h4_timeouts", "regs_access",
                      "irq_mask"};
endfunction

task automatic run_error_test();
  case (cfg.test)
    "mem_errors":      test_mem_errors();
    "poison":          test_poison();
    "protocol_errors": test_protocol_errors();
    "h4_timeouts":     test_h4_timeouts();
    "regs_access":     test_regs_access();
    "irq_mask":        test_irq_mask();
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
  io_txn = bridge.write_line(line_b, FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 0, 3);
  wait_io(io_txn);
  clear_interrupts();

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
