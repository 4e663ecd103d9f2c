// APB4 register block.
module mkc_regs
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // APB4
  input  logic                   apb_psel,
  input  logic                   apb_penable,
  input  logic                   apb_pwrite,
  input  logic [APB_ADDR_W-1:0]  apb_paddr,
  input  logic [31:0]            apb_pwdata,
  input  logic [3:0]             apb_pstrb,
  input  logic [2:0]             apb_pprot,
  output logic                   apb_pready,
  output logic [31:0]            apb_prdata,
  output logic                   apb_pslverr,

  // CONFIGURATION
  output logic [NUM_STREAMS-1:0] rg_wt_b_late,
  output logic [TIMEOUT_W-1:0]   rg_cu_timeout [NUM_STREAMS],
  output logic [15:0]            rg_cu_int_mask,
  output mkc_reg_cmd_t           rg_cu_cmd,

  // STATUS
  input  mkc_stream_state_e      cu_all_stream_state [NUM_STREAMS],
  input  logic [NUM_STREAMS-1:0] cu_rg_idle,
  input  logic [ERR_COUNT_W-1:0] cu_rg_err_count [NUM_STREAMS],
  input  logic [15:0]            cu_rg_int_status,
  input  logic                   cu_rg_log_valid,
  input  mkc_err_record_t        cu_rg_log_head,
  input  logic [7:0]             cu_rg_log_level,
  input  logic [COUNTER_W-1:0]   cu_rg_log_overflow,
  input  logic [COUNTER_W-1:0]   cu_rg_counter [NUM_ERR_TYPES]
);

  typedef enum logic [1:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_e;

  localparam logic [15:0] INT_STATUS_BITS = 16'h9FFF;  // error types 0..12 and log overflow
  localparam logic [6:0] STREAM_BLOCK_BASE = 7'(REG_STREAM_BASE / STREAM_STRIDE);

  access_e                access;
  mkc_err_record_t        log_head;
  logic [31:0]            read_value;
  logic                   setup;
  logic                   write_en;
  logic [15:0]            write_mask;
  logic [15:0]            write_value;
  logic                   stream_hit;
  mkc_stream_t            stream_index;
  logic [4:0]             stream_offset;

  logic                   pready_q;
  logic [31:0]            prdata_q;
  logic                   pslverr_q;
  logic [15:0]            int_mask_q;
  logic [NUM_STREAMS-1:0] b_late_q;
  logic [TIMEOUT_W-1:0]   timeout_q [NUM_STREAMS];
  mkc_reg_cmd_t           cmd_d;
  mkc_reg_cmd_t           cmd_q;
  logic                   log_pop;
  logic [15:0]            int_clear;
  logic [2:0]             unused_pprot;
  logic [17:0]            unused_write_high;

  // DECODE
  // The head registers read zero while the log is empty.
  assign log_head = cu_rg_log_valid ? cu_rg_log_head : '0;

  // Bits 11:5 of the address name a 32-byte stream block.
  assign stream_offset = apb_paddr[4:0];

  always_comb begin
    stream_hit   = 1'b0;
    stream_index = '0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (apb_paddr[11:5] == STREAM_BLOCK_BASE + 7'(s)) begin
        stream_hit   = 1'b1;
        stream_index = STREAM_W'(s);
      end
    end
  end

  always_comb begin
    access     = ACCESS_NONE;
    read_value = '0;
    if (apb_paddr[1:0] == 2'b00) begin
      unique case (apb_paddr)
        REG_ID: begin
          access     = ACCESS_RO;
          read_value = MKC_ID_VALUE;
        end
        REG_PARAM0: begin
          access     = ACCESS_RO;
          read_value = {8'(NUM_SLICES), 8'(NUM_STREAMS), 8'(NUM_RD_TRACKERS), 8'(NUM_WR_TRACKERS)};
        end
        REG_PARAM1: begin
          access     = ACCESS_RO;
          read_value = {8'(ID_W), 8'(ADDR_W), 16'(DATA_WIDTH)};
        end
        REG_INT_STATUS: begin
          access     = ACCESS_RO;
          read_value = {16'h0, cu_rg_int_status & INT_STATUS_BITS};
        end
        REG_INT_MASK: begin
          access     = ACCESS_RW;
          read_value = {16'h0, int_mask_q};
        end
        REG_INT_CLEAR: begin
          access = ACCESS_WO;
        end
        REG_LOG_STATUS: begin
          access     = ACCESS_RO;
          read_value = {16'h0, cu_rg_log_level, 7'h0, cu_rg_log_valid};
        end
        REG_LOG_HEAD0: begin
          access     = ACCESS_RO;
          read_value = {log_head.tag, 7'h0, log_head.tag_valid, 3'h0, log_head.stream, 4'h0,
                        log_head.kind};
        end
        REG_LOG_HEAD1: begin
          access     = ACCESS_RO;
          read_value = log_head.line_addr[31:0];
        end
        REG_LOG_HEAD2: begin
          access     = ACCESS_RO;
          read_value = 32'(log_head.line_addr[LINE_ADDR_W-1:32]);
        end
        REG_LOG_POP: begin
          access = ACCESS_WO;
        end
        REG_LOG_OVERFLOW: begin
          access     = ACCESS_RO;
          read_value = cu_rg_log_overflow;
        end
        default: begin
        end
      endcase

      for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
        if (apb_paddr == REG_COUNTER_BASE + APB_ADDR_W'(4 * t)) begin
          access     = ACCESS_RO;
          read_value = cu_rg_counter[t];
        end
      end

      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (stream_hit && (stream_index == STREAM_W'(s))) begin
          unique case (stream_offset)
            SREG_CTRL: begin
              access     = ACCESS_RW;
              read_value = {31'h0, b_late_q[s]};
            end
            SREG_TIMEOUT: begin
              access     = ACCESS_RW;
              read_value = {16'h0, timeout_q[s]};
            end
            SREG_STATUS: begin
              access     = ACCESS_RO;
              read_value = {cu_rg_err_count[s], 11'h0, cu_rg_idle[s], 2'h0, cu_all_stream_state[s]};
            end
            SREG_ERR_COUNT: begin
              access     = ACCESS_RO;
              read_value = {16'h0, cu_rg_err_count[s]};
            end
            SREG_CMD: begin
              access = ACCESS_WO;
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // APB RESPONSE
  // Decode and read data are registered in the setup phase. PREADY is high from
  // cycle 1 after reset, and every output comes from a flop.
  assign setup = apb_psel & ~apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= 1'b1;
      pslverr_q <= setup && ((access == ACCESS_NONE) || (apb_pwrite && (access == ACCESS_RO)));
      if (setup) begin
        prdata_q <= apb_pwrite ? '0 : read_value;
      end
    end
  end

  assign apb_pready  = pready_q;
  assign apb_prdata  = prdata_q;
  assign apb_pslverr = pslverr_q;

  // Protection attributes are ignored.
  assign unused_pprot = apb_pprot;

  // WRITES
  assign write_en = apb_psel & apb_penable & pready_q & apb_pwrite & ~pslverr_q;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      write_mask[8*b+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign write_value = apb_pwdata[15:0] & write_mask;

  // No register has a writable bit above bit 15.
  assign unused_write_high = {apb_pstrb[3:2], apb_pwdata[31:16]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mask_q <= INT_MASK_RESET;
    end else if (write_en && (apb_paddr == REG_INT_MASK)) begin
      int_mask_q <= ((int_mask_q & ~write_mask) | write_value) & INT_STATUS_BITS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_late_q <= '0;
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        timeout_q[s] <= TIMEOUT_RESET;
      end
    end else if (write_en && stream_hit) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (stream_index == STREAM_W'(s)) begin
          if ((stream_offset == SREG_CTRL) && apb_pstrb[0]) begin
            b_late_q[s] <= write_value[0];
          end
          if (stream_offset == SREG_TIMEOUT) begin
            timeout_q[s] <= (timeout_q[s] & ~write_mask) | write_value;
          end
        end
      end
    end
  end

  // COMMANDS
  // A pop or an interrupt clear acts at the end of its own access cycle, so it leaves
  // unregistered. Stream commands have three cycles and go through cmd_q.
  assign log_pop   = write_en & (apb_paddr == REG_LOG_POP);
  assign int_clear = (write_en && (apb_paddr == REG_INT_CLEAR)) ? write_value : '0;

  always_comb begin
    cmd_d = '0;
    if (write_en) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (stream_hit && (stream_index == STREAM_W'(s)) && (stream_offset == SREG_CMD)) begin
          cmd_d.drain[s]    = write_value[0];
          cmd_d.reenable[s] = write_value[1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (write_en || (cmd_q != '0)) begin
      cmd_q <= cmd_d;
    end
  end

  // OUTPUTS
  assign rg_wt_b_late   = b_late_q;
  assign rg_cu_timeout  = timeout_q;
  assign rg_cu_int_mask = int_mask_q;

  always_comb begin
    rg_cu_cmd           = cmd_q;
    rg_cu_cmd.log_pop   = log_pop;
    rg_cu_cmd.int_clear = int_clear;
  end

endmodule
