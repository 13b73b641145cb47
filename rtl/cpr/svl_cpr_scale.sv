// Product of a signed value and a constant, as a carry-save sum of shifted copies.
module svl_cpr_scale #(
    parameter int WIDTH  = 32,
    parameter int IN_W   = 16,
    parameter int FACTOR = 1    // zero or positive
) (
    input  logic signed [ IN_W-1:0] value_i,
    output logic        [WIDTH-1:0] product_o
);

  `include "svl_assert.svh"

  localparam int FACTOR_W = (FACTOR > 1) ? $clog2(FACTOR + 1) : 1;
  localparam int TERMS = (FACTOR > 0) ? $countones(FACTOR) : 1;

  logic [TERMS-1:0][WIDTH-1:0] copy;
  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;

  always_comb begin
    int index;
    copy  = '0;
    index = 0;
    for (int i = 0; i < FACTOR_W; i++) begin
      if ((FACTOR >> i) % 2 == 1) begin
        copy[index] = WIDTH'(value_i) << i;
        index++;
      end
    end
  end

  svl_cpr_csa #(
      .N(TERMS),
      .W(WIDTH)
  ) u_csa (
      .operand_i(copy),
      .sum_o    (sum),
      .carry_o  (carry)
  );

  svl_cpr_add #(
      .W(WIDTH)
  ) u_add (
      .a_i  (sum),
      .b_i  (carry),
      .sum_o(product_o)
  );

  `SVL_ASSERT_INIT(a_factor, FACTOR >= 0)

endmodule
