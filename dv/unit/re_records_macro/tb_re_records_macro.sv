// Unit test of the record RAMs mapped to the fakeregfile macro and its simulation model.
module tb_re_records_macro;

  // The file list defines ASD_SYN_FAKERAM, so the same traffic runs on the macro
  tb_re_records u_tb_re_records ();

endmodule
