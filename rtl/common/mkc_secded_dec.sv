// (72,64) SECDED decoder, corrects one bit and flags two.
module mkc_secded_dec (
  input  logic [63:0] data_i,
  input  logic [7:0]  check_i,
  output logic [63:0] data_o,
  output logic        single_o,  // one bit corrected
  output logic        double_o   // uncorrectable
);

  function automatic logic [6:0] data_position(int unsigned bit_index);
    int unsigned position;
    int unsigned count;
    position = 3;
    count    = 0;
    while (1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) begin
          return 7'(position);
        end
        count++;
      end
      position++;
    end
  endfunction

  logic [6:0] syndrome;
  logic       parity_error;

  // SYNDROME
  always_comb begin
    syndrome = check_i[6:0];
    for (int unsigned j = 0; j < 64; j++) begin
      for (int unsigned k = 0; k < 7; k++) begin
        if (data_position(j)[k]) begin
          syndrome[k] ^= data_i[j];
        end
      end
    end
  end

  assign parity_error = ^{data_i, check_i};

  // CORRECTION
  always_comb begin
    for (int unsigned j = 0; j < 64; j++) begin
      data_o[j] = data_i[j] ^ (parity_error & (syndrome == data_position(j)));
    end
  end

  // A syndrome beyond position 71 cannot come from one flipped bit.
  assign single_o = parity_error & ((syndrome == '0) | (syndrome <= 7'd71));
  assign double_o = (syndrome != '0) & (~parity_error | (syndrome > 7'd71));

endmodule
