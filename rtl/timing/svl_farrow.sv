// Cubic Lagrange Farrow section for one real component, Horner in mu.
module svl_farrow
  import svl_pkg::*;
#(
    parameter  int MU_W   = 12,
    localparam int STAGES = 6
) (
    input  logic                    clk_i,
    input  logic signed [SMP_W-1:0] s0_i,
    input  logic signed [SMP_W-1:0] s1_i,
    input  logic signed [SMP_W-1:0] s2_i,
    input  logic signed [SMP_W-1:0] s3_i,
    input  logic        [ MU_W-1:0] mu_i,
    output logic signed [SMP_W-1:0] y_o
);

  `include "svl_assert.svh"

  localparam int C_W = SMP_W + 5;  // coefficients scaled by 6
  localparam int V_W = SMP_W + 8;  // Horner partial sums
  localparam int PROD_W = V_W + MU_W + 2;
  localparam int SCALE_W = 16;
  localparam logic signed [SCALE_W:0] SIXTH = 17'sd10923;  // 1/6 * 2^16
  localparam int SIXTH_PROD_W = V_W + SCALE_W + 1;
  localparam logic signed [PROD_W-1:0] MU_HALF = PROD_W'(1) << (MU_W - 1);
  localparam logic signed [SIXTH_PROD_W-1:0] SCALE_HALF = SIXTH_PROD_W'(1) << (SCALE_W - 1);

  // COEFFICIENTS
  logic signed [C_W-1:0] s0, s1, s2, s3;
  logic signed [C_W-1:0] c3_q, c2_q, c1_q, c0_q;
  logic [MU_W-1:0] mu1_q;

  assign s0 = C_W'(s0_i);
  assign s1 = C_W'(s1_i);
  assign s2 = C_W'(s2_i);
  assign s3 = C_W'(s3_i);

  always_ff @(posedge clk_i) begin
    c3_q  <= s3 - s0 + 3 * (s1 - s2);
    c2_q  <= 3 * (s0 + s2) - 6 * s1;
    c1_q  <= 6 * s2 - 2 * s0 - 3 * s1 - s3;
    c0_q  <= 6 * s1;
    mu1_q <= mu_i;
  end

  // HORNER STEPS
  // The coefficient and the rounding constant enter below the product, so each
  // step is one multiply-accumulate with a single carry chain. Adding coef after
  // the shift gives the same value, because coef*2^12 has no fraction bits.
  function automatic logic signed [V_W-1:0] horner(input logic signed [V_W-1:0] acc,
                                                   input logic [MU_W-1:0] mu,
                                                   input logic signed [V_W-1:0] coef);
    logic signed [PROD_W-1:0] mac;
    mac = $signed({1'b0, mu}) * acc + (PROD_W'(coef) <<< MU_W) + MU_HALF;
    return V_W'(mac >>> MU_W);
  endfunction

  logic signed [V_W-1:0] v2_q, v1_q, v0_q;
  logic signed [C_W-1:0] c1_2_q, c0_2_q, c0_3_q;
  logic [MU_W-1:0] mu2_q, mu3_q;

  always_ff @(posedge clk_i) begin
    v2_q   <= horner(V_W'(c3_q), mu1_q, V_W'(c2_q));
    c1_2_q <= c1_q;
    c0_2_q <= c0_q;
    mu2_q  <= mu1_q;

    v1_q   <= horner(v2_q, mu2_q, V_W'(c1_2_q));
    c0_3_q <= c0_2_q;
    mu3_q  <= mu2_q;

    v0_q   <= horner(v1_q, mu3_q, V_W'(c0_3_q));
  end

  // SCALE BY 1/6, ROUND AND SATURATE
  logic signed [SIXTH_PROD_W-1:0] sixth_q;
  logic signed [SIXTH_PROD_W-1:0] sixth_round;
  localparam logic signed [SMP_W-1:0] SMP_MAX = {1'b0, {(SMP_W - 1) {1'b1}}};
  localparam logic signed [SMP_W-1:0] SMP_MIN = {1'b1, {(SMP_W - 1) {1'b0}}};

  always_ff @(posedge clk_i) begin
    sixth_q <= v0_q * SIXTH;
  end

  assign sixth_round = (sixth_q + SCALE_HALF) >>> SCALE_W;

  always_ff @(posedge clk_i) begin
    if (sixth_round > SIXTH_PROD_W'(SMP_MAX)) begin
      y_o <= SMP_MAX;
    end else if (sixth_round < SIXTH_PROD_W'(SMP_MIN)) begin
      y_o <= SMP_MIN;
    end else begin
      y_o <= SMP_W'(sixth_round);
    end
  end

  `SVL_ASSERT_INIT(a_stages, STAGES == 6)

endmodule
