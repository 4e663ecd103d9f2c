// Netlist started from X, reset with every input driven; control outputs must be known after it.
`timescale 1ns / 1ps

module tb_gate_reset #(
  parameter int DATA_WIDTH   = 512,
  parameter int IDLE_CYCLES  = 3,   // clock edges before reset, every flop still X
  parameter int RESET_CYCLES = 4,
  parameter int CHECK_CYCLES = 64
);

  // WIDTHS
  // Icarus cannot read mkc_pkg, so the struct widths are written out. A port width that no
  // longer matches the netlist is reported by the calling script as a failure.
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int ID_W = 10;
  localparam int ADDR_W = 48;
  localparam int LEN_W = 8;
  localparam int AXUSER_W = 7;
  localparam int APB_ADDR_W = 12;
  localparam int FAB_REQ_W = 58;
  localparam int FAB_ACK_W = 12;
  localparam int FAB_WDAT_W = 13;
  localparam int FAB_RXREQ_W = 12;
  localparam int FAB_RXRSP_W = 14;
  localparam int FAB_RDAT_W = 11;

  // CLOCK AND RESET
  reg clk   = 1'b0;
  reg rst_n = 1'b1;

  always #1.5 clk = ~clk;

  // INPUTS
  reg                  axi_awvalid = 1'b0;
  reg [ID_W-1:0]       axi_awid;
  reg [ADDR_W-1:0]     axi_awaddr;
  reg [LEN_W-1:0]      axi_awlen;
  reg [2:0]            axi_awsize;
  reg [1:0]            axi_awburst;
  reg [AXUSER_W-1:0]   axi_awuser;
  reg                  axi_wvalid  = 1'b0;
  reg [DATA_WIDTH-1:0] axi_wdata;
  reg [STRB_W-1:0]     axi_wstrb;
  reg                  axi_wlast;
  reg [POISON_W-1:0]   axi_wuser;
  reg                  axi_bready  = 1'b1;
  reg                  axi_arvalid = 1'b0;
  reg [ID_W-1:0]       axi_arid;
  reg [ADDR_W-1:0]     axi_araddr;
  reg [LEN_W-1:0]      axi_arlen;
  reg [2:0]            axi_arsize;
  reg [1:0]            axi_arburst;
  reg [AXUSER_W-1:0]   axi_aruser;
  reg                  axi_rready  = 1'b1;

  reg                   fab_txreq_rd_credit = 1'b0;
  reg                   fab_txreq_wr_credit = 1'b0;
  reg                   fab_txrsp_credit    = 1'b0;
  reg                   fab_txdat_credit    = 1'b0;
  reg                   fab_rxreq_valid     = 1'b0;
  reg [FAB_RXREQ_W-1:0] fab_rxreq;
  reg                   fab_rxrsp_valid     = 1'b0;
  reg [FAB_RXRSP_W-1:0] fab_rxrsp;
  reg                   fab_rxdat_valid     = 1'b0;
  reg [FAB_RDAT_W-1:0]  fab_rxdat;
  reg [DATA_WIDTH-1:0]  fab_rxdat_data;
  reg [POISON_W-1:0]    fab_rxdat_poison;

  reg                  apb_psel    = 1'b0;
  reg                  apb_penable = 1'b0;
  reg                  apb_pwrite  = 1'b0;
  reg [APB_ADDR_W-1:0] apb_paddr;
  reg [31:0]           apb_pwdata;
  reg [3:0]            apb_pstrb;
  reg [2:0]            apb_pprot;

  // OUTPUTS
  wire                  axi_awready;
  wire                  axi_wready;
  wire                  axi_bvalid;
  wire [ID_W-1:0]       axi_bid;
  wire [1:0]            axi_bresp;
  wire                  axi_arready;
  wire                  axi_rvalid;
  wire [ID_W-1:0]       axi_rid;
  wire [DATA_WIDTH-1:0] axi_rdata;
  wire [1:0]            axi_rresp;
  wire                  axi_rlast;
  wire [POISON_W-1:0]   axi_ruser;
  wire                  fab_txreq_rd_valid;
  wire [FAB_REQ_W-1:0]  fab_txreq_rd;
  wire                  fab_txreq_wr_valid;
  wire [FAB_REQ_W-1:0]  fab_txreq_wr;
  wire                  fab_txrsp_valid;
  wire [FAB_ACK_W-1:0]  fab_txrsp;
  wire                  fab_txdat_valid;
  wire [FAB_WDAT_W-1:0] fab_txdat;
  wire [DATA_WIDTH-1:0] fab_txdat_data;
  wire [STRB_W-1:0]     fab_txdat_mask;
  wire [POISON_W-1:0]   fab_txdat_poison;
  wire                  fab_rxreq_credit;
  wire                  fab_rxrsp_credit;
  wire                  fab_rxdat_credit;
  wire                  apb_pready;
  wire [31:0]           apb_prdata;
  wire                  apb_pslverr;
  wire                  irq;

  mkc_iocu u_dut (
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

  // CONTROL OUTPUTS
  localparam int CONTROLS = 14;

  wire [CONTROLS-1:0] control = {
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_arready,
    axi_rvalid,
    fab_txreq_rd_valid,
    fab_txreq_wr_valid,
    fab_txrsp_valid,
    fab_txdat_valid,
    fab_rxreq_credit,
    fab_rxrsp_credit,
    fab_rxdat_credit,
    apb_pready,
    irq
  };

  function automatic [8*20-1:0] control_name(input integer index);
    case (index)
      13:      control_name = "axi_awready";
      12:      control_name = "axi_wready";
      11:      control_name = "axi_bvalid";
      10:      control_name = "axi_arready";
      9:       control_name = "axi_rvalid";
      8:       control_name = "fab_txreq_rd_valid";
      7:       control_name = "fab_txreq_wr_valid";
      6:       control_name = "fab_txrsp_valid";
      5:       control_name = "fab_txdat_valid";
      4:       control_name = "fab_rxreq_credit";
      3:       control_name = "fab_rxrsp_credit";
      2:       control_name = "fab_rxdat_credit";
      1:       control_name = "apb_pready";
      default: control_name = "irq";
    endcase
  endfunction

  // DATA PATTERN
  // Payload inputs carry a fixed known pattern, so an X at an output can only come from the
  // netlist's own state.
  function automatic [DATA_WIDTH-1:0] pattern(input integer salt);
    integer word;
    begin
      for (word = 0; word < DATA_WIDTH / 32; word = word + 1) begin
        pattern[word*32+:32] = 32'h9E37_79B9 * (word + 1) ^ salt;
      end
    end
  endfunction

  initial begin
    axi_awid         = pattern(1);
    axi_awaddr       = pattern(2);
    axi_awlen        = pattern(3);
    axi_awsize       = pattern(4);
    axi_awburst      = pattern(5);
    axi_awuser       = pattern(6);
    axi_wdata        = pattern(7);
    axi_wstrb        = pattern(8);
    axi_wlast        = 1'b1;
    axi_wuser        = pattern(9);
    axi_arid         = pattern(10);
    axi_araddr       = pattern(11);
    axi_arlen        = pattern(12);
    axi_arsize       = pattern(13);
    axi_arburst      = pattern(14);
    axi_aruser       = pattern(15);
    fab_rxreq        = pattern(16);
    fab_rxrsp        = pattern(17);
    fab_rxdat        = pattern(18);
    fab_rxdat_data   = pattern(19);
    fab_rxdat_poison = pattern(20);
    apb_paddr        = pattern(21);
    apb_pwdata       = pattern(22);
    apb_pstrb        = pattern(23);
    apb_pprot        = pattern(24);
  end

  // SEQUENCE
  integer cycle;
  integer index;
  integer bad_samples = 0;
  integer first_bad_cycle = -1;
  integer unknown_before_reset;
  reg [CONTROLS-1:0] ever_unknown = '0;

  task automatic check_controls(input integer at_cycle);
    begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (!ever_unknown[index]) begin
            $display("ERROR: %0s is %b in cycle %0d after reset", control_name(index),
                     control[index], at_cycle);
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
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Released mid-cycle, away from the rising edge. Cycle 0 is the rest of that cycle.
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    check_controls(0);
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(cycle);
    end

    if (unknown_before_reset == 0) begin
      $display("FAIL gate_x_reset (no control output was X before reset)");
    end else if (bad_samples == 0) begin
      $display("PASS gate_x_reset (%0d control outputs known for %0d cycles after reset)",
               CONTROLS, CHECK_CYCLES + 1);
    end else begin
      $display("FAIL gate_x_reset (%0d unknown samples, first in cycle %0d)", bad_samples,
               first_bad_cycle);
    end
    $finish;
  end

endmodule
