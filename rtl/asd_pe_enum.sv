// Next child of one level in row-by-row zig-zag order.
module asd_pe_enum
  import asd_pkg::*;
  import asd_pe_pkg::*;
(
    input  mod_e        mod,
    input  level_enum_t current,
    output logic        advance_ok,    // a next child exists in the level
    output level_enum_t advance_next,
    output logic        row_ok,        // a next row exists
    output level_enum_t row_next
);

  label_t  top;
  logic    inner_more;
  logic    outer_more;
  zigzag_t inner_step;
  zigzag_t outer_step;
  label_t  inner_label;
  label_t  outer_label;

  assign top = top_label(mod);
  assign inner_more = (current.inner.high != top) || (current.inner.low != '0);
  assign outer_more = (current.outer.high != top) || (current.outer.low != '0);

  // ZIG-ZAG STEPS
  always_comb begin
    inner_step = current.inner;
    if ((current.inner.prefer_up && current.inner.high != top) || current.inner.low == '0) begin
      inner_step.high = gray_up(current.inner.high);
      inner_step.prefer_up = 1'b0;
      inner_label = inner_step.high;
    end else begin
      inner_step.low = gray_down(current.inner.low);
      inner_step.prefer_up = 1'b1;
      inner_label = inner_step.low;
    end

    outer_step = current.outer;
    if ((current.outer.prefer_up && current.outer.high != top) || current.outer.low == '0) begin
      outer_step.high = gray_up(current.outer.high);
      outer_step.prefer_up = 1'b0;
      outer_label = outer_step.high;
    end else begin
      outer_step.low = gray_down(current.outer.low);
      outer_step.prefer_up = 1'b1;
      outer_label = outer_step.low;
    end
  end

  // NEXT ROW
  always_comb begin
    row_next = current;
    row_next.outer = outer_step;
    row_next.inner.high = current.inner_start;
    row_next.inner.low = current.inner_start;
    row_next.inner.prefer_up = current.inner_start_up;
    row_next.row_first = 1'b1;
    if (current.outer_im) begin
      row_next.sym_im = outer_label;
      row_next.sym_re = current.inner_start;
    end else begin
      row_next.sym_re = outer_label;
      row_next.sym_im = current.inner_start;
    end
  end

  assign row_ok = outer_more;

  // NEXT CHILD IN THE LEVEL
  always_comb begin
    if (inner_more) begin
      advance_next = current;
      advance_next.inner = inner_step;
      advance_next.row_first = 1'b0;
      if (current.outer_im) begin
        advance_next.sym_re = inner_label;
      end else begin
        advance_next.sym_im = inner_label;
      end
    end else begin
      advance_next = row_next;
    end
  end

  assign advance_ok = inner_more || outer_more;

endmodule
