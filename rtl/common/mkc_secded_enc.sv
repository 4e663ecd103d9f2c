// (72,64) SECDED encoder, extended Hamming code.
module mkc_secded_enc (
  input  logic [63:0] data_i,
  output logic [7:0]  check_o
);

  // DATA BIT POSITIONS
  // Data bit j sits at the j-th code position that is not a power of two.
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

  logic [6:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned j = 0; j < 64; j++) begin
      for (int unsigned k = 0; k < 7; k++) begin
        if (data_position(j)[k]) begin
          hamming[k] ^= data_i[j];
        end
      end
    end
  end

  assign check_o = {^{data_i, hamming}, hamming};

endmodule
