// Register block test that drives every register of the C header over APB.
module tb_regs_header
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8
);

  localparam int ACCESS_RO = 1;
  localparam int ACCESS_RW = 2;
  localparam int ACCESS_WO = 3;
  localparam int REPEAT_ERR_TYPE = 1;
  localparam int REPEAT_STREAM = 2;

  // HEADER ACCESS
  import "DPI-C" function int hdr_reg_count();
  import "DPI-C" function string hdr_reg_name(input int i);
  import "DPI-C" function int hdr_reg_offset(
    input int i,
    input int index
  );
  import "DPI-C" function int hdr_reg_repeat(input int i);
  import "DPI-C" function int hdr_reg_access(input int i);
  import "DPI-C" function int hdr_reg_has_reset(input int i);
  import "DPI-C" function int hdr_reg_reset(input int i);
  import "DPI-C" function int hdr_reg_writable(input int i);
  import "DPI-C" function int hdr_field(
    input string reg_name,
    input string field,
    output int mask,
    output int shift
  );
  import "DPI-C" function int hdr_reg_field_mask(input string reg_name);
  import "DPI-C" function int hdr_constant(
    input string name,
    output int value
  );
  import "DPI-C" function int hdr_int_err(input int err_type);
  import "DPI-C" function int hdr_field_get_head0_tag(input int value);
  import "DPI-C" function int hdr_field_prep_timeout(input int value);

  logic                   clk;
  logic                   rst_n;
  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic [APB_ADDR_W-1:0]  apb_paddr;
  logic [31:0]            apb_pwdata;
  logic [3:0]             apb_pstrb;
  logic [2:0]             apb_pprot;
  logic                   apb_pready;
  logic [31:0]            apb_prdata;
  logic                   apb_pslverr;
  logic [NUM_STREAMS-1:0] rg_wt_b_late;
  logic [TIMEOUT_W-1:0]   rg_cu_timeout [NUM_STREAMS];
  logic [15:0]            rg_cu_int_mask;
  mkc_reg_cmd_t           rg_cu_cmd;
  mkc_stream_state_e      cu_all_stream_state [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] cu_rg_idle;
  logic [ERR_COUNT_W-1:0] cu_rg_err_count [NUM_STREAMS];
  logic [15:0]            cu_rg_int_status;
  logic                   cu_rg_log_valid;
  mkc_err_record_t        cu_rg_log_head;
  logic [7:0]             cu_rg_log_level;
  logic [COUNTER_W-1:0]   cu_rg_log_overflow;
  logic [COUNTER_W-1:0]   cu_rg_counter [NUM_ERR_TYPES];

  int errors;
  int accesses;

  mkc_regs #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS     (NUM_STREAMS),
    .NUM_SLICES      (NUM_SLICES)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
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
    .rg_wt_b_late        (rg_wt_b_late),
    .rg_cu_timeout       (rg_cu_timeout),
    .rg_cu_int_mask      (rg_cu_int_mask),
    .rg_cu_cmd           (rg_cu_cmd),
    .cu_all_stream_state (cu_all_stream_state),
    .cu_rg_idle          (cu_rg_idle),
    .cu_rg_err_count     (cu_rg_err_count),
    .cu_rg_int_status    (cu_rg_int_status),
    .cu_rg_log_valid     (cu_rg_log_valid),
    .cu_rg_log_head      (cu_rg_log_head),
    .cu_rg_log_level     (cu_rg_log_level),
    .cu_rg_log_overflow  (cu_rg_log_overflow),
    .cu_rg_counter       (cu_rg_counter)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %s", $time, message);
  endfunction

  // APB MASTER
  // Signals change at the falling edge, and the access phase must complete at once.
  task automatic apb_idle();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_pstrb   = 4'h0;
  endtask

  task automatic apb_transfer(input bit write, input int addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = APB_ADDR_W'(addr);
    apb_pwdata  = write ? wdata : 32'($urandom);
    apb_pstrb   = write ? strb : 4'h0;
    apb_pprot   = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (!apb_pready) begin
      fail($sformatf("wait state at 0x%03x", addr));
    end
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(posedge clk);
    accesses++;
    @(negedge clk);
    apb_idle();
  endtask

  task automatic read_reg(input int addr, output logic [31:0] rdata, output bit err);
    apb_transfer(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  task automatic write_reg(input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                           output bit err);
    logic [31:0] unused_rdata;
    apb_transfer(1'b1, addr, wdata, strb, unused_rdata, err);
  endtask

  task automatic expect_read(input int addr, input logic [31:0] expected, input string what);
    logic [31:0] rdata;
    bit          err;
    read_reg(addr, rdata, err);
    if (err) begin
      fail($sformatf("%s: read of 0x%03x answered pslverr", what, addr));
    end else if (rdata !== expected) begin
      fail($sformatf("%s: 0x%03x read 0x%08x, expected 0x%08x", what, addr, rdata, expected));
    end
  endtask

  // HEADER LOOKUPS
  function automatic int reg_index(string name);
    for (int i = 0; i < hdr_reg_count(); i++) begin
      if (hdr_reg_name(i) == name) begin
        return i;
      end
    end
    fail($sformatf("register %s missing from the header", name));
    return 0;
  endfunction

  function automatic int reg_addr(string name, int index = 0);
    return hdr_reg_offset(reg_index(name), index);
  endfunction

  function automatic int repeat_count(int i);
    case (hdr_reg_repeat(
        i
    ))
      REPEAT_ERR_TYPE: return NUM_ERR_TYPES;
      REPEAT_STREAM:   return NUM_STREAMS;
      default:         return 1;
    endcase
  endfunction

  function automatic int constant(string name);
    int value;
    if (hdr_constant(name, value) == 0) begin
      fail($sformatf("constant %s missing from the header", name));
    end
    return value;
  endfunction

  task automatic expect_field(input string reg_name, input string field, input int index,
                              input longint expected);
    int          mask;
    int          shift;
    logic [31:0] rdata;
    bit          err;
    longint      value;
    if (hdr_field(reg_name, field, mask, shift) == 0) begin
      fail($sformatf("field %s.%s missing from the header", reg_name, field));
      return;
    end
    read_reg(reg_addr(reg_name, index), rdata, err);
    value = longint'((rdata & mask) >> shift);
    if (err || (value != expected)) begin
      fail($sformatf(
           "%s[%0d].%s read %0d (err %0d), expected %0d",
           reg_name,
           index,
           field,
           value,
           err,
           expected
           ));
    end
    if ((rdata & ~hdr_reg_field_mask(reg_name)) != 0) begin
      fail($sformatf("%s[%0d] reserved bits set: 0x%08x", reg_name, index, rdata));
    end
  endtask

  // STATUS INPUTS
  task automatic randomize_status();
    @(negedge clk);
    cu_rg_int_status   = 16'($urandom);
    cu_rg_log_valid    = 1'($urandom);
    cu_rg_log_level    = 8'($urandom);
    cu_rg_log_overflow = $urandom;
    cu_rg_log_head     = {$urandom, $urandom};
    cu_rg_log_head.kind = mkc_err_type_e'($urandom_range(NUM_ERR_TYPES - 1));
    cu_rg_idle         = NUM_STREAMS'({$urandom, $urandom});
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      cu_rg_counter[t] = $urandom;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      cu_all_stream_state[s] = mkc_stream_state_e'($urandom_range(2));
      cu_rg_err_count[s]     = 16'($urandom);
    end
  endtask

  // CHECKS
  task automatic check_map();
    int stride;
    if (reg_addr("ID") != int'(REG_ID)) fail("ID offset");
    if (reg_addr("PARAM0") != int'(REG_PARAM0)) fail("PARAM0 offset");
    if (reg_addr("PARAM1") != int'(REG_PARAM1)) fail("PARAM1 offset");
    if (reg_addr("INT_STATUS") != int'(REG_INT_STATUS)) fail("INT_STATUS offset");
    if (reg_addr("INT_MASK") != int'(REG_INT_MASK)) fail("INT_MASK offset");
    if (reg_addr("INT_CLEAR") != int'(REG_INT_CLEAR)) fail("INT_CLEAR offset");
    if (reg_addr("LOG_STATUS") != int'(REG_LOG_STATUS)) fail("LOG_STATUS offset");
    if (reg_addr("LOG_HEAD0") != int'(REG_LOG_HEAD0)) fail("LOG_HEAD0 offset");
    if (reg_addr("LOG_HEAD1") != int'(REG_LOG_HEAD1)) fail("LOG_HEAD1 offset");
    if (reg_addr("LOG_HEAD2") != int'(REG_LOG_HEAD2)) fail("LOG_HEAD2 offset");
    if (reg_addr("LOG_POP") != int'(REG_LOG_POP)) fail("LOG_POP offset");
    if (reg_addr("LOG_OVERFLOW") != int'(REG_LOG_OVERFLOW)) fail("LOG_OVERFLOW offset");
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      if (reg_addr("COUNTER", t) != int'(REG_COUNTER_BASE) + 4 * t) fail("COUNTER offset");
    end
    stride = STREAM_STRIDE;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int base = int'(REG_STREAM_BASE) + stride * s;
      if (reg_addr("S_CTRL", s) != base + int'(SREG_CTRL)) fail("S_CTRL offset");
      if (reg_addr("S_TIMEOUT", s) != base + int'(SREG_TIMEOUT)) fail("S_TIMEOUT offset");
      if (reg_addr("S_STATUS", s) != base + int'(SREG_STATUS)) fail("S_STATUS offset");
      if (reg_addr("S_ERR_COUNT", s) != base + int'(SREG_ERR_COUNT)) fail("S_ERR_COUNT offset");
      if (reg_addr("S_CMD", s) != base + int'(SREG_CMD)) fail("S_CMD offset");
    end
    if (constant("STREAM_BASE") != int'(REG_STREAM_BASE)) fail("STREAM_BASE");
    if (constant("STREAM_STRIDE") != stride) fail("STREAM_STRIDE");
    if (constant("COUNTER_BASE") != int'(REG_COUNTER_BASE)) fail("COUNTER_BASE");
    if (constant("ERR_WR_CMP_DATA") != int'(ERR_WR_CMP_DATA)) fail("ERR_WR_CMP_DATA");
    if (constant("ERR_WR_CMP_NONDATA") != int'(ERR_WR_CMP_NONDATA)) fail("ERR_WR_CMP_NONDATA");
    if (constant("ERR_WR_TIMEOUT") != int'(ERR_WR_TIMEOUT)) fail("ERR_WR_TIMEOUT");
    if (constant("ERR_WBUF_DED") != int'(ERR_WBUF_DED)) fail("ERR_WBUF_DED");
    if (constant("ERR_RD_DATA") != int'(ERR_RD_DATA)) fail("ERR_RD_DATA");
    if (constant("ERR_RD_POISON") != int'(ERR_RD_POISON)) fail("ERR_RD_POISON");
    if (constant("ERR_RBUF_DED") != int'(ERR_RBUF_DED)) fail("ERR_RBUF_DED");
    if (constant("ERR_RD_TIMEOUT") != int'(ERR_RD_TIMEOUT)) fail("ERR_RD_TIMEOUT");
    if (constant("ERR_PROTOCOL") != int'(ERR_PROTOCOL)) fail("ERR_PROTOCOL");
    if (constant("ERR_STREAM_RANGE") != int'(ERR_STREAM_RANGE)) fail("ERR_STREAM_RANGE");
    if (constant("EVT_WBUF_SEC") != int'(EVT_WBUF_SEC)) fail("EVT_WBUF_SEC");
    if (constant("EVT_RBUF_SEC") != int'(EVT_RBUF_SEC)) fail("EVT_RBUF_SEC");
    if (constant("EVT_DEV_POISON") != int'(EVT_DEV_POISON)) fail("EVT_DEV_POISON");
    if (constant("NUM_ERR_TYPES") != NUM_ERR_TYPES) fail("NUM_ERR_TYPES");
    if (constant("INT_LOG_OVERFLOW") != (1 << INT_OVERFLOW_BIT)) fail("INT_LOG_OVERFLOW");
    if (constant("INT_ALL") != 'h9FFF) fail("INT_ALL");
    if (constant("INT_MASK_WRITABLE") != 'h9FFF) fail("INT_MASK_WRITABLE");
    if (constant("STATE_NORMAL") != int'(STREAM_NORMAL)) fail("STATE_NORMAL");
    if (constant("STATE_CONTAINED") != int'(STREAM_CONTAINED)) fail("STATE_CONTAINED");
    if (constant("STATE_DRAINING") != int'(STREAM_DRAINING)) fail("STATE_DRAINING");
    if (hdr_reg_reset(reg_index("ID")) != int'(MKC_ID_VALUE)) fail("ID value");
    if (hdr_reg_reset(reg_index("INT_MASK")) != int'(INT_MASK_RESET)) fail("INT_MASK reset");
    if (hdr_reg_reset(reg_index("S_TIMEOUT")) != int'(TIMEOUT_RESET)) fail("S_TIMEOUT reset");
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      if (hdr_int_err(t) != (1 << t)) fail($sformatf("INT_ERR(%0d)", t));
    end
    if (hdr_field_get_head0_tag(32'hA5000000) != 'hA5) fail("FIELD_GET");
    if (hdr_field_prep_timeout(32'h12345) != 'h2345) fail("FIELD_PREP");
  endtask

  // Every header register reads without error, and its reset value where it has one.
  task automatic check_reset_values();
    for (int i = 0; i < hdr_reg_count(); i++) begin
      for (int index = 0; index < repeat_count(i); index++) begin
        logic [31:0] rdata;
        bit          err;
        read_reg(hdr_reg_offset(i, index), rdata, err);
        if (err) begin
          fail($sformatf("%s[%0d] read answered pslverr", hdr_reg_name(i), index));
        end else if (hdr_reg_access(i) == ACCESS_WO && rdata != 0) begin
          fail($sformatf("%s[%0d] write-only read 0x%08x", hdr_reg_name(i), index, rdata));
        end else if (hdr_reg_has_reset(i) != 0 && rdata != 32'(hdr_reg_reset(i))) begin
          fail(
              $sformatf(
              "%s[%0d] reset 0x%08x, header 0x%08x", hdr_reg_name(i), index, rdata, hdr_reg_reset(i)
              ));
        end
      end
    end
  endtask

  function automatic logic [31:0] rw_output(string name, int index);
    if (name == "INT_MASK") return 32'(rg_cu_int_mask);
    if (name == "S_CTRL") return 32'(rg_wt_b_late[index]);
    if (name == "S_TIMEOUT") return 32'(rg_cu_timeout[index]);
    fail($sformatf("no output known for %s", name));
    return '0;
  endfunction

  // Read-write registers: full writes, byte strobes and the unit outputs behind them.
  task automatic check_rw();
    for (int i = 0; i < hdr_reg_count(); i++) begin
      if (hdr_reg_access(i) != ACCESS_RW) continue;
      for (int index = 0; index < repeat_count(i); index++) begin
        int          addr     = hdr_reg_offset(i, index);
        logic [31:0] writable = 32'(hdr_reg_writable(i));
        logic [31:0] pattern  = $urandom;
        string       name     = hdr_reg_name(i);
        bit          err;
        write_reg(addr, 32'hFFFF_FFFF, 4'hF, err);
        if (err) fail($sformatf("%s[%0d] write answered pslverr", name, index));
        expect_read(addr, writable, name);
        if (rw_output(name, index) != writable) fail($sformatf("%s[%0d] output", name, index));
        write_reg(addr, 32'h0, 4'hF, err);
        expect_read(addr, 32'h0, name);
        if (rw_output(name, index) != 0) fail($sformatf("%s[%0d] output", name, index));
        for (int b = 0; b < 4; b++) begin
          write_reg(addr, pattern, 4'(1 << b), err);
        end
        expect_read(addr, pattern & writable, {name, " byte strobes"});
        write_reg(addr, ~pattern, 4'h0, err);
        expect_read(addr, pattern & writable, {name, " empty strobe"});
        if (rw_output(name, index) != (pattern & writable)) begin
          fail($sformatf("%s[%0d] output", name, index));
        end
        write_reg(addr, 32'(hdr_reg_reset(i)), 4'hF, err);
      end
    end

    // one value per stream, read back after all are written
    for (int s = 0; s < NUM_STREAMS; s++) begin
      bit err;
      write_reg(reg_addr("S_TIMEOUT", s), 32'(s * 997 + 3), 4'hF, err);
      write_reg(reg_addr("S_CTRL", s), 32'(s % 3 == 1), 4'hF, err);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      expect_field("S_TIMEOUT", "TICKS", s, longint'(16'(s * 997 + 3)));
      expect_field("S_CTRL", "LATE_B", s, longint'(s % 3 == 1));
      if (rg_cu_timeout[s] != 16'(s * 997 + 3) || rg_wt_b_late[s] != (s % 3 == 1)) begin
        fail($sformatf("stream %0d outputs", s));
      end
    end
  endtask

  // Read-only registers refuse writes and keep their value.
  task automatic check_ro();
    randomize_status();
    for (int i = 0; i < hdr_reg_count(); i++) begin
      if (hdr_reg_access(i) != ACCESS_RO) continue;
      for (int index = 0; index < repeat_count(i); index++) begin
        int          addr = hdr_reg_offset(i, index);
        logic [31:0] previous;
        bit          err;
        read_reg(addr, previous, err);
        write_reg(addr, ~previous, 4'hF, err);
        if (!err) fail($sformatf("%s[%0d] write without pslverr", hdr_reg_name(i), index));
        if (rg_cu_cmd != '0) fail("command pulse from a read-only write");
        expect_read(addr, previous, {hdr_reg_name(i), " after write"});
      end
    end
  endtask

  // The command is seen for exactly one cycle after the write completes.
  task automatic expect_command(input mkc_reg_cmd_t expected, input string what);
    #1;
    if (rg_cu_cmd != expected) begin
      fail($sformatf("%s: command 0x%0x, expected 0x%0x", what, rg_cu_cmd, expected));
    end
    @(negedge clk);
    if (rg_cu_cmd != '0) fail($sformatf("%s: command longer than one cycle", what));
  endtask

  // A pop or an interrupt clear is seen in the access cycle itself, a stream command one
  // cycle later.
  task automatic write_command(input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                               input mkc_reg_cmd_t expected, input string what);
    mkc_reg_cmd_t in_access;
    mkc_reg_cmd_t after_access;
    in_access           = '0;
    in_access.log_pop   = expected.log_pop;
    in_access.int_clear = expected.int_clear;
    after_access        = expected ^ in_access;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = APB_ADDR_W'(addr);
    apb_pwdata  = wdata;
    apb_pstrb   = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (!apb_pready || apb_pslverr) fail($sformatf("%s: write not accepted", what));
    if (rg_cu_cmd != in_access) begin
      fail($sformatf(
           "%s: command 0x%0x in the access cycle, expected 0x%0x", what, rg_cu_cmd, in_access));
    end
    @(negedge clk);
    apb_idle();
    expect_command(after_access, what);
  endtask

  task automatic check_commands();
    mkc_reg_cmd_t expected;
    expected = '0;
    expected.int_clear = 16'hFFFF;
    write_command(reg_addr("INT_CLEAR"), 32'hFFFF_FFFF, 4'hF, expected, "INT_CLEAR all");
    expected = '0;
    expected.int_clear = 16'h00FF;
    write_command(reg_addr("INT_CLEAR"), 32'hFFFF_FFFF, 4'h1, expected, "INT_CLEAR low byte");
    expected = '0;
    expected.int_clear = 16'(hdr_int_err(constant("ERR_PROTOCOL")));
    write_command(reg_addr("INT_CLEAR"), 32'(hdr_int_err(constant("ERR_PROTOCOL"))), 4'hF, expected,
                  "INT_CLEAR protocol");
    expected = '0;
    expected.log_pop = 1'b1;
    write_command(reg_addr("LOG_POP"), 32'h0, 4'hF, expected, "LOG_POP");
    for (int s = 0; s < NUM_STREAMS; s++) begin
      expected = '0;
      expected.drain[s] = 1'b1;
      write_command(reg_addr("S_CMD", s), 32'(constant("S_CMD_DRAIN")), 4'hF, expected, "drain");
      expected = '0;
      expected.reenable[s] = 1'b1;
      write_command(reg_addr("S_CMD", s), 32'(constant("S_CMD_REENABLE")), 4'hF, expected,
                    "re-enable");
    end
  endtask

  task automatic check_fields();
    mkc_err_record_t head;
    for (int round = 0; round < 6; round++) begin
      randomize_status();
      expect_field("PARAM0", "NUM_WR_TRACKERS", 0, NUM_WR_TRACKERS);
      expect_field("PARAM0", "NUM_RD_TRACKERS", 0, NUM_RD_TRACKERS);
      expect_field("PARAM0", "NUM_STREAMS", 0, NUM_STREAMS);
      expect_field("PARAM0", "NUM_SLICES", 0, NUM_SLICES);
      expect_field("PARAM1", "DATA_WIDTH", 0, DATA_WIDTH);
      expect_field("PARAM1", "ADDR_WIDTH", 0, 48);
      expect_field("PARAM1", "ID_WIDTH", 0, 10);
      expect_read(reg_addr("INT_STATUS"), 32'(cu_rg_int_status) & 32'(constant("INT_ALL")),
                  "INT_STATUS");
      expect_read(reg_addr("INT_MASK"), 32'(hdr_reg_reset(reg_index("INT_MASK"))), "INT_MASK");
      // the head registers read zero while the log is empty
      head = cu_rg_log_valid ? cu_rg_log_head : '0;
      expect_field("LOG_STATUS", "VALID", 0, cu_rg_log_valid);
      expect_field("LOG_STATUS", "LEVEL", 0, cu_rg_log_level);
      expect_field("LOG_HEAD0", "TYPE", 0, head.kind);
      expect_field("LOG_HEAD0", "STREAM", 0, head.stream);
      expect_field("LOG_HEAD0", "TAG_VALID", 0, head.tag_valid);
      expect_field("LOG_HEAD0", "TAG", 0, head.tag);
      expect_read(reg_addr("LOG_HEAD1"), head.line_addr[31:0], "LOG_HEAD1");
      expect_field("LOG_HEAD2", "LINE_HIGH", 0, head.line_addr[41:32]);
      expect_read(reg_addr("LOG_OVERFLOW"), cu_rg_log_overflow, "LOG_OVERFLOW");
      for (int t = 0; t < NUM_ERR_TYPES; t++) begin
        expect_read(reg_addr("COUNTER", t), cu_rg_counter[t], "COUNTER");
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        expect_field("S_STATUS", "STATE", s, cu_all_stream_state[s]);
        expect_field("S_STATUS", "IDLE", s, cu_rg_idle[s]);
        expect_field("S_STATUS", "ERR_COUNT", s, cu_rg_err_count[s]);
        expect_field("S_ERR_COUNT", "COUNT", s, cu_rg_err_count[s]);
      end
    end
  endtask

  // Every word that the header does not name answers pslverr and changes nothing.
  task automatic check_holes();
    bit defined [int];
    int holes;
    for (int i = 0; i < hdr_reg_count(); i++) begin
      for (int index = 0; index < repeat_count(i); index++) begin
        defined[hdr_reg_offset(i, index)] = 1'b1;
      end
    end
    holes = 0;
    for (int addr = 0; addr < (1 << APB_ADDR_W); addr += 4) begin
      logic [31:0]            rdata;
      bit                     err;
      logic [15:0]            int_mask;
      logic [NUM_STREAMS-1:0] b_late;
      if (defined.exists(addr)) begin
        read_reg(addr + 1 + (addr / 4) % 3, rdata, err);
        if (!err) fail($sformatf("unaligned read near 0x%03x without pslverr", addr));
        continue;
      end
      holes++;
      int_mask = rg_cu_int_mask;
      b_late   = rg_wt_b_late;
      read_reg(addr, rdata, err);
      if (!err) fail($sformatf("read of hole 0x%03x without pslverr", addr));
      write_reg(addr, 32'hFFFF_FFFF, 4'hF, err);
      if (!err) fail($sformatf("write of hole 0x%03x without pslverr", addr));
      #1;
      if (rg_cu_cmd != '0 || rg_cu_int_mask != int_mask || rg_wt_b_late != b_late) begin
        fail($sformatf("write of hole 0x%03x changed state", addr));
      end
    end
    $display("RESULT holes checked %0d", holes);
  endtask

  task automatic check_back_to_back();
    // setup phases follow access phases with psel held high
    int addrs[3];
    addrs[0] = reg_addr("ID");
    addrs[1] = reg_addr("PARAM1");
    addrs[2] = reg_addr("INT_MASK");
    @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite  = 1'b0;
      apb_paddr   = APB_ADDR_W'(addrs[k]);
      @(negedge clk);
      apb_penable = 1'b1;
      #1;
      if (!apb_pready || apb_pslverr) fail("back-to-back access");
      if (k == 0 && apb_prdata != MKC_ID_VALUE) fail("back-to-back ID");
      if (k == 1 && apb_prdata[15:0] != 16'(DATA_WIDTH)) fail("back-to-back PARAM1");
      @(negedge clk);
    end
    apb_idle();
  endtask

  // Reset ends with a setup phase, so the access phase falls in cycle 1 after reset.
  task automatic first_access(input int addr, input logic [31:0] expected);
    @(negedge clk);
    rst_n       = 1'b1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = APB_ADDR_W'(addr);
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (!apb_pready || apb_pslverr || apb_prdata != expected) begin
      fail($sformatf(
           "access in cycle 1: ready %0d error %0d data 0x%08x, expected 0x%08x",
           apb_pready,
           apb_pslverr,
           apb_prdata,
           expected
           ));
    end
    @(negedge clk);
    apb_idle();
  endtask

  // Reset in the middle of an access, then an access in the first cycle after it.
  task automatic check_reset_in_access();
    bit err;
    write_reg(reg_addr("INT_MASK"), 32'h0000_0003, 4'hF, err);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = APB_ADDR_W'(reg_addr("S_CMD", 0));
    apb_pwdata  = 32'(constant("S_CMD_DRAIN"));
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    if (apb_pready || apb_pslverr || apb_prdata != 0 || rg_cu_cmd != '0) begin
      fail("outputs not cleared by reset");
    end
    repeat (3) begin
      @(negedge clk);
      if (apb_pready) fail("pready high in reset");
    end
    apb_idle();
    first_access(reg_addr("INT_MASK"), 32'(hdr_reg_reset(reg_index("INT_MASK"))));
    check_reset_values();
  endtask

  // SEQUENCE
  initial begin
    errors   = 0;
    accesses = 0;
    rst_n    = 1'b1;
    #1;
    rst_n    = 1'b0;
    apb_paddr  = '0;
    apb_pwdata = '0;
    apb_pprot  = '0;
    apb_idle();
    randomize_status();

    // an access attempt while reset is held
    @(negedge clk);
    apb_psel = 1'b1;
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (apb_pready) fail("pready high in reset");
    end
    apb_idle();

    first_access(reg_addr("ID"), 32'(hdr_reg_reset(reg_index("ID"))));

    check_map();
    check_reset_values();
    check_rw();
    check_ro();
    check_commands();
    check_fields();
    check_back_to_back();
    check_holes();
    check_reset_in_access();

    $display("RESULT apb accesses %0d", accesses);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #5000000;
    $display("TEST FAILED time-out");
    $finish;
  end

endmodule
