// Home netlist started from X, reset with every input driven; control outputs must be known after it.
`timescale 1ns / 1ps

module tb_gate_reset_home #(
  parameter int DATA_WIDTH    = 512,
  parameter int NUM_CPU_PORTS = 4,
  parameter int IDLE_CYCLES   = 3,   // clock edges before reset, every flop still X
  parameter int RESET_CYCLES  = 4,
  parameter int CHECK_CYCLES  = 64
);

  // WIDTHS
  // Icarus cannot read mkc_fabric_pkg or mkc_home_pkg, so the struct widths are written out. A
  // port width that no longer matches the netlist is reported by the calling script as a
  // failure. The netlist carries each CPU port array as one vector of NUM_CPU_PORTS elements.
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int SLICE_W = 3;
  localparam int MEM_ID_W = 9;
  localparam int MEM_ADDR_W = 48;
  localparam int MEM_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int FAB_REQ_W = 58;
  localparam int FAB_ACK_W = 12;
  localparam int FAB_WDAT_W = 13;
  localparam int FAB_RXREQ_W = 12;
  localparam int FAB_RXRSP_W = 14;
  localparam int FAB_RDAT_W = 11;
  localparam int CHI_REQ_W = 57;
  localparam int CHI_RSP_W = 15;
  localparam int CHI_WDAT_W = 15;
  localparam int CHI_RXREQ_W = 57;
  localparam int CHI_RXRSP_W = 14;
  localparam int CHI_RDAT_W = 16;
  localparam int PORTS = NUM_CPU_PORTS;

  // CLOCK AND RESET
  reg clk           = 1'b0;
  reg rst_n         = 1'b1;
  reg io_link_rst_n = 1'b1;

  always #1.5 clk = ~clk;

  // INPUTS
  reg [SLICE_W-1:0] slice_id = '0;

  reg                   io_rxreq_rd_valid = 1'b0;
  reg [FAB_REQ_W-1:0]   io_rxreq_rd;
  reg                   io_rxreq_wr_valid = 1'b0;
  reg [FAB_REQ_W-1:0]   io_rxreq_wr;
  reg                   io_rxrsp_valid    = 1'b0;
  reg [FAB_ACK_W-1:0]   io_rxrsp;
  reg                   io_rxdat_valid    = 1'b0;
  reg [FAB_WDAT_W-1:0]  io_rxdat;
  reg [DATA_WIDTH-1:0]  io_rxdat_data;
  reg [STRB_W-1:0]      io_rxdat_mask;
  reg [POISON_W-1:0]    io_rxdat_poison;
  reg                   io_txreq_credit   = 1'b0;
  reg                   io_txrsp_credit   = 1'b0;
  reg                   io_txdat_credit   = 1'b0;

  reg [PORTS-1:0]            cpu_rxreq_valid  = '0;
  reg [PORTS*CHI_REQ_W-1:0]  cpu_rxreq;
  reg [PORTS-1:0]            cpu_rxrsp_valid  = '0;
  reg [PORTS*CHI_RSP_W-1:0]  cpu_rxrsp;
  reg [PORTS-1:0]            cpu_rxdat_valid  = '0;
  reg [PORTS*CHI_WDAT_W-1:0] cpu_rxdat;
  reg [PORTS*DATA_WIDTH-1:0] cpu_rxdat_data;
  reg [PORTS*POISON_W-1:0]   cpu_rxdat_poison;
  reg [PORTS-1:0]            cpu_txreq_credit = '0;
  reg [PORTS-1:0]            cpu_txrsp_credit = '0;
  reg [PORTS-1:0]            cpu_txdat_credit = '0;

  reg                  mem_awready = 1'b1;
  reg                  mem_wready  = 1'b1;
  reg                  mem_bvalid  = 1'b0;
  reg [MEM_ID_W-1:0]   mem_bid;
  reg [1:0]            mem_bresp;
  reg                  mem_arready = 1'b1;
  reg                  mem_rvalid  = 1'b0;
  reg [MEM_ID_W-1:0]   mem_rid;
  reg [DATA_WIDTH-1:0] mem_rdata;
  reg [1:0]            mem_rresp;
  reg                  mem_rlast;
  reg [POISON_W-1:0]   mem_ruser;

  reg                  apb_psel    = 1'b0;
  reg                  apb_penable = 1'b0;
  reg                  apb_pwrite  = 1'b0;
  reg [APB_ADDR_W-1:0] apb_paddr;
  reg [31:0]           apb_pwdata;
  reg [3:0]            apb_pstrb;
  reg [2:0]            apb_pprot;

  // OUTPUTS
  wire                        io_rxreq_rd_credit;
  wire                        io_rxreq_wr_credit;
  wire                        io_rxrsp_credit;
  wire                        io_rxdat_credit;
  wire                        io_txreq_valid;
  wire [FAB_RXREQ_W-1:0]      io_txreq;
  wire                        io_txrsp_valid;
  wire [FAB_RXRSP_W-1:0]      io_txrsp;
  wire                        io_txdat_valid;
  wire [FAB_RDAT_W-1:0]       io_txdat;
  wire [DATA_WIDTH-1:0]       io_txdat_data;
  wire [POISON_W-1:0]         io_txdat_poison;

  wire [PORTS-1:0]             cpu_rxreq_credit;
  wire [PORTS-1:0]             cpu_rxrsp_credit;
  wire [PORTS-1:0]             cpu_rxdat_credit;
  wire [PORTS-1:0]             cpu_txreq_valid;
  wire [PORTS*CHI_RXREQ_W-1:0] cpu_txreq;
  wire [PORTS-1:0]             cpu_txrsp_valid;
  wire [PORTS*CHI_RXRSP_W-1:0] cpu_txrsp;
  wire [PORTS-1:0]             cpu_txdat_valid;
  wire [PORTS*CHI_RDAT_W-1:0]  cpu_txdat;
  wire [PORTS*DATA_WIDTH-1:0]  cpu_txdat_data;
  wire [PORTS*POISON_W-1:0]    cpu_txdat_poison;

  wire                  mem_awvalid;
  wire [MEM_ID_W-1:0]   mem_awid;
  wire [MEM_ADDR_W-1:0] mem_awaddr;
  wire [MEM_LEN_W-1:0]  mem_awlen;
  wire [2:0]            mem_awsize;
  wire [1:0]            mem_awburst;
  wire                  mem_wvalid;
  wire [DATA_WIDTH-1:0] mem_wdata;
  wire [STRB_W-1:0]     mem_wstrb;
  wire                  mem_wlast;
  wire [POISON_W-1:0]   mem_wuser;
  wire                  mem_bready;
  wire                  mem_arvalid;
  wire [MEM_ID_W-1:0]   mem_arid;
  wire [MEM_ADDR_W-1:0] mem_araddr;
  wire [MEM_LEN_W-1:0]  mem_arlen;
  wire [2:0]            mem_arsize;
  wire [1:0]            mem_arburst;
  wire                  mem_rready;

  wire        apb_pready;
  wire [31:0] apb_prdata;
  wire        apb_pslverr;
  wire        irq;
  wire        irq_fatal;

  mkc_home u_dut (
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

  // CONTROL OUTPUTS
  // The single outputs sit in the top bits, followed by the six per-port groups, each
  // NUM_CPU_PORTS bits wide with port 0 lowest.
  localparam int SINGLES = 15;
  localparam int GROUPS = 6;
  localparam int CONTROLS = SINGLES + GROUPS * PORTS;

  wire [CONTROLS-1:0] control = {
    io_rxreq_rd_credit,
    io_rxreq_wr_credit,
    io_rxrsp_credit,
    io_rxdat_credit,
    io_txreq_valid,
    io_txrsp_valid,
    io_txdat_valid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    mem_arvalid,
    mem_rready,
    apb_pready,
    irq,
    irq_fatal,
    cpu_rxreq_credit,
    cpu_rxrsp_credit,
    cpu_rxdat_credit,
    cpu_txreq_valid,
    cpu_txrsp_valid,
    cpu_txdat_valid
  };

  function automatic [8*20-1:0] single_name(input integer index);
    case (index)
      14:      single_name = "io_rxreq_rd_credit";
      13:      single_name = "io_rxreq_wr_credit";
      12:      single_name = "io_rxrsp_credit";
      11:      single_name = "io_rxdat_credit";
      10:      single_name = "io_txreq_valid";
      9:       single_name = "io_txrsp_valid";
      8:       single_name = "io_txdat_valid";
      7:       single_name = "mem_awvalid";
      6:       single_name = "mem_wvalid";
      5:       single_name = "mem_bready";
      4:       single_name = "mem_arvalid";
      3:       single_name = "mem_rready";
      2:       single_name = "apb_pready";
      1:       single_name = "irq";
      default: single_name = "irq_fatal";
    endcase
  endfunction

  function automatic [8*20-1:0] group_name(input integer group);
    case (group)
      5:       group_name = "cpu_rxreq_credit";
      4:       group_name = "cpu_rxrsp_credit";
      3:       group_name = "cpu_rxdat_credit";
      2:       group_name = "cpu_txreq_valid";
      1:       group_name = "cpu_txrsp_valid";
      default: group_name = "cpu_txdat_valid";
    endcase
  endfunction

  // DATA PATTERN
  // Payload inputs carry a fixed known pattern, so an X at an output can only come from the
  // netlist's own state. The widest payload is the CPU data of every port.
  localparam int PATTERN_W = PORTS * DATA_WIDTH;

  function automatic [PATTERN_W-1:0] pattern(input integer salt);
    integer word;
    begin
      for (word = 0; word < PATTERN_W / 32; word = word + 1) begin
        pattern[word*32+:32] = 32'h9E37_79B9 * (word + 1) ^ salt;
      end
    end
  endfunction

  initial begin
    io_rxreq_rd      = pattern(1);
    io_rxreq_wr      = pattern(2);
    io_rxrsp         = pattern(3);
    io_rxdat         = pattern(4);
    io_rxdat_data    = pattern(5);
    io_rxdat_mask    = pattern(6);
    io_rxdat_poison  = pattern(7);
    cpu_rxreq        = pattern(8);
    cpu_rxrsp        = pattern(9);
    cpu_rxdat        = pattern(10);
    cpu_rxdat_data   = pattern(11);
    cpu_rxdat_poison = pattern(12);
    mem_bid          = pattern(13);
    mem_bresp        = pattern(14);
    mem_rid          = pattern(15);
    mem_rdata        = pattern(16);
    mem_rresp        = pattern(17);
    mem_rlast        = 1'b1;
    mem_ruser        = pattern(18);
    apb_paddr        = pattern(19);
    apb_pwdata       = pattern(20);
    apb_pstrb        = pattern(21);
    apb_pprot        = pattern(22);
  end

  // SEQUENCE
  integer cycle;
  integer index;
  integer bad_samples = 0;
  integer first_bad_cycle = -1;
  integer unknown_before_reset;
  reg [CONTROLS-1:0] ever_unknown = '0;

  task automatic report_unknown(input integer bit_index, input integer at_cycle);
    integer offset;
    begin
      offset = bit_index - GROUPS * PORTS;
      if (offset >= 0) begin
        $display("ERROR: %0s is %b in cycle %0d after reset", single_name(offset),
                 control[bit_index], at_cycle);
      end else begin
        $display("ERROR: %0s[%0d] is %b in cycle %0d after reset", group_name(bit_index / PORTS),
                 bit_index % PORTS, control[bit_index], at_cycle);
      end
    end
  endtask

  task automatic check_controls(input integer at_cycle);
    begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (!ever_unknown[index]) begin
            report_unknown(index, at_cycle);
          end
          ever_unknown[index] = 1'b1;
          bad_samples = bad_samples + 1;
          if (first_bad_cycle < 0) first_bad_cycle = at_cycle;
        end
      end
    end
  endtask

  initial begin
    repeat (IDLE_CYCLES) @(posedge clk);
    @(negedge clk);

    // Some control output must still be X here, or the start from X did not happen and the
    // check below would prove nothing.
    unknown_before_reset = 0;
    for (index = 0; index < CONTROLS; index = index + 1) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
        unknown_before_reset = unknown_before_reset + 1;
      end
    end
    $display("NOTE: %0d of %0d control outputs unknown before reset", unknown_before_reset,
             CONTROLS);
    rst_n         = 1'b0;
    io_link_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Both resets are released mid-cycle, away from the rising edge. Cycle 0 is the rest of
    // that cycle.
    @(negedge clk);
    rst_n         = 1'b1;
    io_link_rst_n = 1'b1;
    #0.1;
    check_controls(0);
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(cycle);
    end

    if (unknown_before_reset == 0) begin
      $display("FAIL gate_x_reset_home (no control output was X before reset)");
    end else if (bad_samples == 0) begin
      $display("PASS gate_x_reset_home (%0d control outputs known for %0d cycles after reset)",
               CONTROLS, CHECK_CYCLES + 1);
    end else begin
      $display("FAIL gate_x_reset_home (%0d unknown samples, first in cycle %0d)", bad_samples,
               first_bad_cycle);
    end
    $finish;
  end

endmodule
