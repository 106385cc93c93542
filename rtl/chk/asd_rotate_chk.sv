// Bound checker for asd_rotate: slot spacing, one outcome per slot and bank counts.
module asd_rotate_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tim_rot_slot_valid,
    input logic       rot_store_rd_valid,
    input logic       rot_disp_job_valid,
    input logic       rot_egr_erase_valid,
    input logic       rot_regs_late_channel,
    input logic       valid_s8,
    input logic       live_s8,
    input logic       set_load,
    input logic [2:0] layers_s3,
    input logic [3:0] ports_s3,
    input logic [2:0] store_rot_rd_layers,
    input logic [3:0] store_rot_rd_ports
);

  /* verilator lint_off SYNCASYNCNET */

  // SPACING
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tim_rot_slot_valid |=> !tim_rot_slot_valid);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rot_store_rd_valid |=> !rot_store_rd_valid);

  // ONE OUTCOME PER SLOT
  a_slot_reaches_output :
  assert property (@(posedge clk) disable iff (!rst_n) tim_rot_slot_valid |-> ##8 valid_s8);

  a_live_slot_has_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s8 && live_s8 |=> rot_disp_job_valid || rot_egr_erase_valid);

  a_outcome_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_disp_job_valid || rot_egr_erase_valid |-> $past(
      tim_rot_slot_valid, 9
  ));

  a_job_or_erasure :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rot_disp_job_valid && rot_egr_erase_valid));

  a_late_channel_is_erasure :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_regs_late_channel |-> rot_egr_erase_valid);

  // BANK LOAD MATCHES THE SYMBOL
  a_bank_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_load |-> store_rot_rd_layers == layers_s3 && store_rot_rd_ports == ports_s3);

  /* verilator lint_on SYNCASYNCNET */

endmodule
