// Port shell of asd_qr_bank, written by syn/shell/gen_shell.py from syn/sub/asd_qr_bank.f.
/* verilator lint_off UNUSEDPARAM */
module asd_qr_bank
  import asd_qr_pkg::*;
(
    input  logic                 clk,
    input  logic                 bank_write_s1,
    input  logic   [ENTRY_W-1:0] bank_entry_s1,
    input  h_row_t               bank_row_s1,      // one row of masked h
    input  logic   [ENTRY_W-1:0] bank_read_entry,
    output h_row_t               bank_read_row
);
  /* verilator lint_on UNUSEDPARAM */

  logic [136:0] in_bits;
  logic [127:0] out_bits;

  assign in_bits = {>>{bank_write_s1, bank_entry_s1, bank_row_s1, bank_read_entry}};
  assign{>>{bank_read_row}} = out_bits;

  asd_shell_fold #(
      .IN_W (137),
      .OUT_W(128),
      .RESET(1'b0)
  ) u_fold (
      .clk     (clk),
      .rst_n   ('1),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

endmodule
