// Home slice of the last request of every tag, written as the request leaves the port.
module mkc_fp_slice_table
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96
) (
  input  logic         clk,

  // REQUESTS AT THE PORT
  input  logic         wr_valid,
  input  mkc_tag_t     wr_tag,
  input  mkc_slice_t   wr_slice,
  input  logic         rd_valid,
  input  mkc_tag_t     rd_tag,
  input  mkc_slice_t   rd_slice,

  // LOOKUPS
  input  logic         retry_is_read,
  input  mkc_idx_t     retry_index,
  output mkc_slice_t   retry_slice,
  input  mkc_idx_t     data_index,
  output mkc_slice_t   data_slice,
  input  mkc_idx_t     ack_index,
  output mkc_slice_t   ack_slice
);

  mkc_slice_t wr_slice_q [NUM_WR_TRACKERS];
  mkc_slice_t rd_slice_q [NUM_RD_TRACKERS];

  // The table is written from the port registers to keep it off the pick path. A retry
  // reaches the decode stage two cycles after its request was at the port at the earliest.
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
      if (wr_valid && (wr_tag == TAG_W'(i))) begin
        wr_slice_q[i] <= wr_slice;
      end
    end
    for (int unsigned i = 0; i < NUM_RD_TRACKERS; i++) begin
      if (rd_valid && (rd_tag == TAG_W'(NUM_WR_TRACKERS + i))) begin
        rd_slice_q[i] <= rd_slice;
      end
    end
  end

  // LOOKUPS
  always_comb begin
    retry_slice = '0;
    data_slice  = '0;
    ack_slice   = '0;
    for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
      if (!retry_is_read && (retry_index == IDX_W'(i))) begin
        retry_slice |= wr_slice_q[i];
      end
      if (data_index == IDX_W'(i)) begin
        data_slice |= wr_slice_q[i];
      end
      if (ack_index == IDX_W'(i)) begin
        ack_slice |= wr_slice_q[i];
      end
    end
    for (int unsigned i = 0; i < NUM_RD_TRACKERS; i++) begin
      if (retry_is_read && (retry_index == IDX_W'(i))) begin
        retry_slice |= rd_slice_q[i];
      end
    end
  end

endmodule
