// Unit test of the RAM wrappers mapped to fakeram tiles and their simulation models.
module tb_ram_macro;

  // The file list defines ASD_SYN_FAKERAM, so the same traffic runs on the tiles
  tb_ram u_tb_ram ();

endmodule
