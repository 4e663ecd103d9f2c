// Two-entry skid buffer that registers ready and data at full throughput.
module mkc_skid_buffer #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             main_load;
  logic             skid_load;
  logic             ready_q;     // low in reset and in the first cycle after it

  assign in_ready  = ~skid_valid_q & ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

  // The main register refills from the skid entry first so that order is kept.
  assign main_load = ~main_valid_q | out_ready;
  assign skid_load = in_valid & in_ready & main_valid_q & ~out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (main_load) begin
        main_valid_q <= skid_valid_q | (in_valid & in_ready);
      end
      if (main_load) begin
        skid_valid_q <= 1'b0;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
