// Fractional-pacing slot generator for one symbol and one consumer.
module asd_timing_slot
  import asd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                start,
    input cycle_t              start_time,  // slot of RE 0
    input logic                clear,
    input logic   [PACE_W-1:0] pacing,
    input logic   [     K_W:0] limit,
    input cycle_t              now_next,    // tim_now + 1

    output logic         fire,  // the slot of RE count is on the next cycle
    output logic [K_W:0] count  // slots issued so far
);

  localparam int FRAC_W = PACE_W / 2;

  logic                active_q;
  cycle_t              next_q;
  logic   [FRAC_W-1:0] frac_q;
  logic   [     K_W:0] count_q;
  logic   [  FRAC_W:0] frac_sum;

  assign fire = active_q && (now_next == next_q) && (count_q < limit);
  assign frac_sum = {1'b0, frac_q} + {1'b0, pacing[FRAC_W-1:0]};
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      next_q   <= '0;
      frac_q   <= '0;
      count_q  <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      next_q   <= start_time;
      frac_q   <= '0;
      count_q  <= '0;
    end else if (clear) begin
      active_q <= 1'b0;
      count_q  <= '0;
    end else if (fire) begin
      next_q  <= next_q + cycle_t'(pacing[PACE_W-1:FRAC_W]) + cycle_t'(frac_sum[FRAC_W]);
      frac_q  <= frac_sum[FRAC_W-1:0];
      count_q <= count_q + 1'b1;
    end
  end

endmodule
