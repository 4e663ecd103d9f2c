// The RAM bench again, with the wrapper tiled from the register-file macro models.
module tb_ram_macro;

  tb_ram u_bench ();

endmodule
