// Assertions on the APB slave and command outputs of the register block.
module mkc_regs_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 32
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [31:0]           apb_pwdata,
  input logic                  apb_pready,
  input logic                  apb_pslverr,
  input mkc_reg_cmd_t          rg_cu_cmd
);

  logic write_done;
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign write_done = apb_psel & apb_penable & apb_pready & apb_pwrite & ~apb_pslverr;

  // MASTER RULES
  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable;
  endproperty
  assume_setup_then_access :
  assume property (setup_then_access);

  property access_holds_request;
    @(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
        apb_paddr
    ) && $stable(
        apb_pwrite
    ) && $stable(
        apb_pwdata
    );
  endproperty
  assume_access_holds_request :
  assume property (access_holds_request);

  // SLAVE RULES
  // PREADY is high from cycle 1 after reset.
  property zero_wait_states;
    @(posedge clk) disable iff (!active_q) apb_pready;
  endproperty
  assert_zero_wait_states :
  assert property (zero_wait_states);

  property error_only_in_access;
    @(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable;
  endproperty
  assert_error_only_in_access :
  assert property (error_only_in_access);

  // Sampled without disable, since pready must stay low while reset is asserted.
  property not_ready_in_reset;
    @(posedge clk) !rst_n |-> !apb_pready;
  endproperty
  assert_not_ready_in_reset :
  assert property (not_ready_in_reset);

  // COMMANDS
  // Stream commands follow the write by one cycle, a pop or a clear comes with it.
  logic stream_command;
  logic access_command;

  assign stream_command = (rg_cu_cmd.drain != '0) || (rg_cu_cmd.reenable != '0);
  assign access_command = rg_cu_cmd.log_pop || (rg_cu_cmd.int_clear != '0);

  property command_after_write;
    @(posedge clk) disable iff (!rst_n) stream_command |-> $past(
        write_done
    );
  endproperty
  assert_command_after_write :
  assert property (command_after_write);

  property command_in_write;
    @(posedge clk) disable iff (!rst_n) access_command |-> write_done;
  endproperty
  assert_command_in_write :
  assert property (command_in_write);

  property command_is_pulse;
    @(posedge clk) disable iff (!rst_n) stream_command |=> !stream_command;
  endproperty
  assert_command_is_pulse :
  assert property (command_is_pulse);

  property command_streams_exist;
    @(posedge clk) disable iff (!rst_n)
      ((rg_cu_cmd.drain | rg_cu_cmd.reenable) >> NUM_STREAMS) == '0;
  endproperty
  assert_command_streams_exist :
  assert property (command_streams_exist);

endmodule

bind mkc_regs mkc_regs_checker #(
  .NUM_STREAMS(NUM_STREAMS)
) u_regs_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .apb_psel    (apb_psel),
  .apb_penable (apb_penable),
  .apb_pwrite  (apb_pwrite),
  .apb_paddr   (apb_paddr),
  .apb_pwdata  (apb_pwdata),
  .apb_pready  (apb_pready),
  .apb_pslverr (apb_pslverr),
  .rg_cu_cmd   (rg_cu_cmd)
);
