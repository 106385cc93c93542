// Register unit test with the counter saturation run, selected by the plusargs file.
module tb_regs_saturate;

  tb_regs u_tb ();

endmodule
