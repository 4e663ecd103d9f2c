// (72,64) SECDED decoder, corrects one bit and flags two.
module mkc_secded_dec
  import mkc_fabric_pkg::*;
(
  input  logic [63:0] data_i,
  input  logic [7:0]  check_i,
  output logic [63:0] data_o,
  output logic        single_o,  // one bit corrected
  output logic        double_o   // uncorrectable
);

  logic [6:0] syndrome;
  logic       parity_error;

  // SYNDROME
  for (genvar k = 0; k < 7; k++) begin : g_syndrome
    assign syndrome[k] = check_i[k] ^ (^(data_i & SECDED_MASKS[k]));
  end

  assign parity_error = ^{data_i, check_i};

  // CORRECTION
  for (genvar j = 0; j < 64; j++) begin : g_correct
    localparam mkc_secded_position_t POSITION = mkc_secded_position(j);
    assign data_o[j] = data_i[j] ^ (parity_error & (syndrome == POSITION));
  end

  // A syndrome beyond position 71 cannot come from one flipped bit.
  assign single_o = parity_error & (syndrome <= 7'd71);
  assign double_o = (syndrome != '0) & (~parity_error | (syndrome > 7'd71));

endmodule
