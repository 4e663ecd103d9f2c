// Checker for the SECDED decoder outputs.
module mkc_secded_dec_checker (
  input logic single_o,
  input logic double_o
);

  always_comb begin
    assert (!(single_o && double_o))
    else $error("decoder flags one and two errors at once");
  end

endmodule

bind mkc_secded_dec mkc_secded_dec_checker u_checker (
  .single_o (single_o),
  .double_o (double_o)
);
