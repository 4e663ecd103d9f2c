// Tag table of one ingress port: the tracker of each tag and the tags refused and not resent.
module mkc_hn_tag_table
  import mkc_fabric_pkg::*;
#(
  parameter int unsigned READS   = 3,
  parameter int unsigned INDEX_W = 8,
  localparam int unsigned TAGS   = 1 << TAG_W
) (
  input  logic               clk,
  input  logic               rst_n,

  // LOOKUPS
  input  mkc_tag_t           read_tag [READS],
  output logic [INDEX_W-1:0] read_index [READS],
  output logic [READS-1:0]   read_refused,

  // ALLOCATION
  input  logic               write_valid,
  input  mkc_tag_t           write_tag,
  input  logic [INDEX_W-1:0] write_index,

  // REFUSALS
  input  logic               refuse_valid,
  input  mkc_tag_t           refuse_tag,
  input  logic               resend_valid,
  input  mkc_tag_t           resend_tag,
  input  logic               clear_refused  // link reset of the port
);

  logic [INDEX_W-1:0] index_q [TAGS];
  logic [TAGS-1:0]    refused_q;

  // An entry is only a hint. It counts when the tracker it names is busy with this port
  // and tag, so a tracker that frees leaves its entry behind.
  for (genvar r = 0; r < READS; r++) begin : g_read
    assign read_index[r]   = index_q[read_tag[r]];
    assign read_refused[r] = refused_q[read_tag[r]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        index_q[t] <= '0;
      end
    end else if (write_valid) begin
      index_q[write_tag] <= write_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else if (clear_refused) begin
      refused_q <= '0;
    end else begin
      if (resend_valid) begin
        refused_q[resend_tag] <= 1'b0;
      end
      if (refuse_valid) begin
        refused_q[refuse_tag] <= 1'b1;
      end
    end
  end

endmodule
