// Checker for the home memory port: AXI handshakes, W after its AW, reset and command hold.
module mkc_hn_memory_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH = 512
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  mem_awvalid,
  input logic                  mem_awready,
  input logic [MEM_ID_W-1:0]   mem_awid,
  input logic [MEM_ADDR_W-1:0] mem_awaddr,
  input logic                  mem_wvalid,
  input logic                  mem_wready,
  input logic                  mem_wlast,
  input logic                  mem_bready,
  input logic                  mem_arvalid,
  input logic                  mem_arready,
  input logic [MEM_ID_W-1:0]   mem_arid,
  input logic [MEM_ADDR_W-1:0] mem_araddr,
  input logic                  mem_rready,
  input mkc_hn_mem_command_t   tk_mem_command_q,
  input logic                  mem_tk_ready,
  input mkc_hn_mem_done_t      mem_tk_read_done,
  input mkc_hn_mem_beat_t      mem_all_r_q
);

  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;

  // W BURSTS AGAINST AW
  logic [15:0] aw_sent_q;
  logic [15:0] w_bursts_q;
  logic        w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q  <= '0;
      w_bursts_q <= '0;
      w_beat_q   <= 1'b0;
    end else begin
      if (mem_awvalid && mem_awready) begin
        aw_sent_q <= aw_sent_q + 1'b1;
      end
      if (mem_wvalid && mem_wready) begin
        w_beat_q <= !mem_wlast;
        if (mem_wlast) begin
          w_bursts_q <= w_bursts_q + 1'b1;
        end
      end
    end
  end

  property p_w_after_aw;
    @(posedge clk) disable iff (!rst_n) mem_wvalid |-> w_bursts_q < aw_sent_q + 16'(mem_awvalid);
  endproperty
  assert property (p_w_after_aw)
  else $error("memory port: W beat before its AW");

  property p_wlast;
    @(posedge clk) disable iff (!rst_n) mem_wvalid |-> mem_wlast == (ROWS == 1 || w_beat_q);
  endproperty
  assert property (p_wlast)
  else $error("memory port: WLAST not on the last beat of the line");

  // AXI HANDSHAKES
  property p_ar_hold;
    @(posedge clk) disable iff (!rst_n) mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
        {mem_arid, mem_araddr}
    );
  endproperty
  assert property (p_ar_hold)
  else $error("memory port: AR changed before it was taken");

  property p_aw_hold;
    @(posedge clk) disable iff (!rst_n) mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
        {mem_awid, mem_awaddr}
    );
  endproperty
  assert property (p_aw_hold)
  else $error("memory port: AW changed before it was taken");

  property p_w_hold;
    @(posedge clk) disable iff (!rst_n) mem_wvalid && !mem_wready |=> mem_wvalid;
  endproperty
  assert property (p_w_hold)
  else $error("memory port: W dropped before it was taken");

  // Nothing is offered or taken while the home is in reset.
  property p_reset_quiet;
    @(posedge clk)
    !rst_n |-> !(mem_arvalid || mem_awvalid || mem_wvalid || mem_rready || mem_bready);
  endproperty
  assert property (p_reset_quiet)
  else $error("memory port: valid or ready high during reset");

  // TRACKER SIDE
  property p_command_hold;
    @(posedge clk) disable iff (!rst_n) tk_mem_command_q.valid && !mem_tk_ready |=> $stable(
        tk_mem_command_q
    );
  endproperty
  assert property (p_command_hold)
  else $error("memory port: tracker command changed before it was taken");

  property p_read_done_last;
    @(posedge clk) disable iff (!rst_n)
    mem_tk_read_done.valid |-> mem_all_r_q.valid && mem_all_r_q.last &&
        mem_all_r_q.id == mem_tk_read_done.id;
  endproperty
  assert property (p_read_done_last)
  else $error("memory port: read done without the last beat of its burst");

endmodule

bind mkc_hn_memory mkc_hn_memory_checker #(
  .DATA_WIDTH(DATA_WIDTH)
) u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .mem_awvalid      (mem_awvalid),
  .mem_awready      (mem_awready),
  .mem_awid         (mem_awid),
  .mem_awaddr       (mem_awaddr),
  .mem_wvalid       (mem_wvalid),
  .mem_wready       (mem_wready),
  .mem_wlast        (mem_wlast),
  .mem_bready       (mem_bready),
  .mem_arvalid      (mem_arvalid),
  .mem_arready      (mem_arready),
  .mem_arid         (mem_arid),
  .mem_araddr       (mem_araddr),
  .mem_rready       (mem_rready),
  .tk_mem_command_q (tk_mem_command_q),
  .mem_tk_ready     (mem_tk_ready),
  .mem_tk_read_done (mem_tk_read_done),
  .mem_all_r_q      (mem_all_r_q)
);
