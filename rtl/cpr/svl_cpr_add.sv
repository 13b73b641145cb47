// Carry-select sum of two words, modulo 2^W, in segments that each add both ways.
module svl_cpr_add #(
    parameter int W = 40,
    parameter int SEGMENT = 10  // bits per segment
) (
    input  logic [W-1:0] a_i,
    input  logic [W-1:0] b_i,
    output logic [W-1:0] sum_o
);

  `include "svl_assert.svh"

  localparam int SEGMENTS = (W + SEGMENT - 1) / SEGMENT;

  // The carry out of the top segment is dropped, as the sum is modulo 2^W.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEGMENTS:0] carry;  // into each segment
  /* verilator lint_on UNUSEDSIGNAL */

  assign carry[0] = 1'b0;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int LOW = s * SEGMENT;
    localparam int BITS = (W - LOW < SEGMENT) ? W - LOW : SEGMENT;

    logic [BITS:0] plain;
    logic [BITS:0] plus_one;

    assign plain = {1'b0, a_i[LOW+:BITS]} + {1'b0, b_i[LOW+:BITS]};
    assign plus_one = {1'b0, a_i[LOW+:BITS]} + {1'b0, b_i[LOW+:BITS]} + (BITS + 1)'(1);
    assign sum_o[LOW+:BITS] = carry[s] ? plus_one[BITS-1:0] : plain[BITS-1:0];
    assign carry[s+1] = carry[s] ? plus_one[BITS] : plain[BITS];
  end

  `SVL_ASSERT_INIT(a_segment, SEGMENT >= 1 && W >= 1)

endmodule
