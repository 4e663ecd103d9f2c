// Tracker attribute lookup by index, built as a decoded AND-OR.
module mkc_cu_lookup #(
  parameter int unsigned NUM_ENTRIES = 64,
  parameter int unsigned WIDTH       = 42,
  localparam int unsigned INDEX_W    = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1
) (
  input  logic [WIDTH-1:0]   entries_i [NUM_ENTRIES],
  input  logic [INDEX_W-1:0] index_i,
  output logic [WIDTH-1:0]   entry_o
);

  // An index past the last entry selects nothing and reads zero.
  logic [NUM_ENTRIES-1:0] select;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      select[e] = (index_i == INDEX_W'(e));
    end
  end

  always_comb begin
    entry_o = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      entry_o |= entries_i[e] & {WIDTH{select[e]}};
    end
  end

endmodule
