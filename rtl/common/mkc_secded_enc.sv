// (72,64) SECDED encoder, extended Hamming code.
module mkc_secded_enc
  import mkc_fabric_pkg::*;
(
  input  logic [63:0] data_i,
  output logic [7:0]  check_o
);

  logic [6:0] hamming;

  for (genvar k = 0; k < 7; k++) begin : g_check
    assign hamming[k] = ^(data_i & SECDED_MASKS[k]);
  end

  assign check_o = {^{data_i, hamming}, hamming};

endmodule
