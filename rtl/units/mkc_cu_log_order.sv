// Arrival order of the held log records of the sources that share an event type.
module mkc_cu_log_order
  import mkc_pkg::*;
#(
  parameter int unsigned            NUM_SOURCES = 13,
  parameter logic [NUM_SOURCES-1:0] SHARED      = '0,  // reports a type that another source reports
  parameter logic [NUM_SOURCES-1:0] SOONER      = '0   // reaches its holding register a cycle sooner
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic [NUM_SOURCES-1:0] load_i,
  input  logic [NUM_SOURCES-1:0] valid_i,
  input  mkc_err_type_e          kind_i [NUM_SOURCES],
  output logic [NUM_SOURCES-1:0] oldest_o
);

  localparam int unsigned NUM_PAIRS = NUM_SOURCES * (NUM_SOURCES - 1) / 2;

  // One bit per pair p < q, in row order.
  function automatic int unsigned pair_index(int unsigned p, int unsigned q);
    return p * NUM_SOURCES - p * (p + 1) / 2 + q - p - 1;
  endfunction

  // PAIR ORDER
  // A record loaded into its holding register is younger than every record already held.
  // Records loaded in one cycle are ordered by source, except that the record of a sooner
  // source is the younger one, because its event came a cycle after the others'.
  logic [NUM_PAIRS-1:0] first_q;  // the lower source holds the older record

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        for (int unsigned q = p + 1; q < NUM_SOURCES; q++) begin
          if (SHARED[p] && SHARED[q] && (load_i[p] || load_i[q])) begin
            first_q[pair_index(p, q)] <= load_i[q] & (~load_i[p] | ~SOONER[p] | SOONER[q]);
          end
        end
      end
    end
  end

  // OLDEST OF ITS TYPE
  always_comb begin
    oldest_o = '1;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      for (int unsigned q = p + 1; q < NUM_SOURCES; q++) begin
        if (SHARED[p] && SHARED[q] && kind_i[p] == kind_i[q]) begin
          if (valid_i[q] && !first_q[pair_index(p, q)]) begin
            oldest_o[p] = 1'b0;
          end
          if (valid_i[p] && first_q[pair_index(p, q)]) begin
            oldest_o[q] = 1'b0;
          end
        end
      end
    end
  end

endmodule
