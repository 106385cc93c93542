// Channel bind request, bank count check and the held per-slot load.
module asd_timing_channel
  import asd_pkg::*;
#(
    localparam int STEP_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Strobe check
    input logic              strobe_accept,
    input logic              busy_q,
    input logic [STEP_W-1:0] step_q,
    input logic              decide,
    input logic              checks_ok_q,
    input logic              reload_q,
    input logic [SLOT_W-1:0] pend_slot_q,
    input logic [       2:0] pend_layers,
    input logic [       3:0] pend_ports,
    input logic              pend_per_slot,

    // Channel fetch answer
    input logic       fetch_tim_bind_valid,
    input logic       fetch_tim_bind_hit,
    input logic       fetch_tim_bind_bank,
    input logic [2:0] fetch_tim_bind_layers,
    input logic [3:0] fetch_tim_bind_ports,

    // Binding of the new symbol
    output logic              bind_valid_q,
    output logic              counts_ok_q,
    output logic              bound_hit,
    output logic              new_bank,
    output logic              new_miss,
    output logic              hold_valid_q,
    output logic [SLOT_W-1:0] hold_slot_q,
    output logic              hold_bank_q
);

  localparam logic [STEP_W-1:0] STEP_BIND = 6'd8;
  localparam logic [STEP_W-1:0] STEP_BIND_LAST = 6'd40;
  localparam logic [STEP_W-1:0] STEP_COUNTS = 6'd41;

  // HELD SLOT LOAD
  logic hold_miss_q;
  logic [2:0] hold_layers_q;
  logic [3:0] hold_ports_q;

  // BIND REQUEST AND ANSWER
  logic bind_wait_q;
  logic bind_got_q;
  logic bind_hit_q;
  logic bind_bank_q;
  logic [2:0] bind_layers_q;
  logic [3:0] bind_ports_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_valid_q <= 1'b0;
      bind_wait_q <= 1'b0;
      bind_got_q <= 1'b0;
      bind_hit_q <= 1'b0;
      bind_bank_q <= 1'b0;
      bind_layers_q <= '0;
      bind_ports_q <= '0;
      counts_ok_q <= 1'b0;
    end else begin
      bind_valid_q <= busy_q && (step_q == STEP_BIND - 1'b1) && checks_ok_q && reload_q;
      if (strobe_accept) begin
        bind_got_q <= 1'b0;
        bind_hit_q <= 1'b0;
      end
      if (busy_q && step_q == STEP_BIND - 1'b1) begin
        bind_wait_q <= checks_ok_q && reload_q;
      end else if (bind_wait_q && fetch_tim_bind_valid) begin
        bind_wait_q <= 1'b0;
        bind_got_q <= 1'b1;
        bind_hit_q <= fetch_tim_bind_hit;
        bind_bank_q <= fetch_tim_bind_bank;
        bind_layers_q <= fetch_tim_bind_layers;
        bind_ports_q <= fetch_tim_bind_ports;
      end else if (busy_q && step_q == STEP_BIND_LAST) begin
        bind_wait_q <= 1'b0;
      end
      if (busy_q && step_q == STEP_COUNTS) begin
        if (reload_q) begin
          counts_ok_q <= !(bind_got_q && bind_hit_q)
              || (bind_layers_q == pend_layers && bind_ports_q == pend_ports);
        end else begin
          counts_ok_q <= hold_miss_q
              || (hold_layers_q == pend_layers && hold_ports_q == pend_ports);
        end
      end
    end
  end

  // BANK OF THE NEW ENTRY
  always_comb begin
    bound_hit = bind_got_q && bind_hit_q;
    if (!checks_ok_q) begin
      new_bank = 1'b0;
      new_miss = 1'b1;
    end else if (reload_q) begin
      new_bank = bind_bank_q;
      new_miss = !bound_hit;
    end else begin
      new_bank = hold_bank_q;
      new_miss = hold_miss_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      hold_slot_q   <= '0;
      hold_bank_q   <= 1'b0;
      hold_miss_q   <= 1'b0;
      hold_layers_q <= '0;
      hold_ports_q  <= '0;
    end else if (decide) begin
      if (checks_ok_q && !pend_per_slot) begin
        hold_valid_q <= 1'b0;
      end else if (checks_ok_q && reload_q) begin
        hold_valid_q  <= 1'b1;
        hold_slot_q   <= pend_slot_q;
        hold_bank_q   <= bind_bank_q;
        hold_miss_q   <= !bound_hit;
        hold_layers_q <= bind_layers_q;
        hold_ports_q  <= bind_ports_q;
      end
    end
  end

endmodule
