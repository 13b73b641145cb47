// One butterfly output: two 15-tap T/2 filters summed into P symbols.
module svl_eq_fir
  import svl_pkg::*;
  import svl_eq_pkg::*;
#(
    parameter  int P   = 32,
    localparam int WIN = 2 * P + HIST
) (
    input  logic               clk_i,
    input  smp_t [    WIN-1:0] a_i,      // window of the first input, oldest first
    input  smp_t [    WIN-1:0] b_i,
    input  tap_t [EQ_TAPS-1:0] tap_a_i,
    input  tap_t [EQ_TAPS-1:0] tap_b_i,
    output sym_t [      P-1:0] y_o
);

  `include "svl_assert.svh"

  localparam int TERMS = 2 * EQ_TAPS;
  localparam int PARTS = 2;  // partial sums left by the tree
  localparam int ROUND_W = ACC_W - OUT_SHIFT;

  // Three multiplies per complex product: k1 = xr*(hr+hi) is shared by both parts,
  // re = k1 - hi*(xr+xi) and im = k1 + hr*(xi-xr), which equal the four-multiply
  // results exactly. k1 is registered on its own, so each stage holds one multiply.
  localparam int K1_W = TAP_W + SMP_W + 1;

  typedef struct packed {
    logic signed [SMP_W:0] sum;   // xr + xi
    logic signed [SMP_W:0] diff;  // xi - xr
  } pre_t;

  function automatic pre_t pre(smp_t x);
    pre_t r;
    r.sum  = (SMP_W + 1)'($signed(x.re)) + (SMP_W + 1)'($signed(x.im));
    r.diff = (SMP_W + 1)'($signed(x.im)) - (SMP_W + 1)'($signed(x.re));
    return r;
  endfunction

  function automatic logic [2*PROD_W-1:0] mul(tap_t h, logic signed [K1_W-1:0] k1, pre_t x_pre);
    logic signed [K1_W:0] re;
    logic signed [K1_W:0] im;
    re = k1 - $signed(h.im) * x_pre.sum + (1 <<< (PROD_SHIFT - 1));
    im = k1 + $signed(h.re) * x_pre.diff + (1 <<< (PROD_SHIFT - 1));
    return {PROD_W'(re >>> PROD_SHIFT), PROD_W'(im >>> PROD_SHIFT)};
  endfunction

  function automatic logic [SYM_W-1:0] round_sat(logic [PARTS-1:0][ACC_W-1:0] part);
    logic signed [  ACC_W-1:0] total;
    logic signed [ROUND_W-1:0] value;
    total = $signed(part[0]) + $signed(part[1]) + ACC_W'(1 << (OUT_SHIFT - 1));
    value = ROUND_W'(total >>> OUT_SHIFT);
    if (value > ROUND_W'((1 << (SYM_W - 1)) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (value < -ROUND_W'(1 << (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return value[SYM_W-1:0];
  endfunction

  // PRE-ADDERS
  // The pre-added window and the tap sums get a register of their own, so the products
  // start from flops with a small fan-out. Both filters of the butterfly register the same
  // window, and the attribute keeps their copies apart.
  logic signed [EQ_TAPS-1:0][TAP_W:0] sum_a_q;
  logic signed [EQ_TAPS-1:0][TAP_W:0] sum_b_q;
  tap_t [EQ_TAPS-1:0] tap_a_q;
  tap_t [EQ_TAPS-1:0] tap_b_q;
  (* keep *) pre_t [WIN-1:0] pre_a_q;
  (* keep *) pre_t [WIN-1:0] pre_b_q;
  (* keep *) logic signed [WIN-1:0][SMP_W-1:0] re_a_q;
  (* keep *) logic signed [WIN-1:0][SMP_W-1:0] re_b_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < EQ_TAPS; t++) begin
      sum_a_q[t] <= (TAP_W + 1)'($signed(tap_a_i[t].re)) + (TAP_W + 1)'($signed(tap_a_i[t].im));
      sum_b_q[t] <= (TAP_W + 1)'($signed(tap_b_i[t].re)) + (TAP_W + 1)'($signed(tap_b_i[t].im));
    end
    tap_a_q <= tap_a_i;
    tap_b_q <= tap_b_i;
    for (int n = 0; n < WIN; n++) begin
      pre_a_q[n] <= pre(a_i[n]);
      pre_b_q[n] <= pre(b_i[n]);
      re_a_q[n]  <= a_i[n].re;
      re_b_q[n]  <= b_i[n].re;
    end
  end

  // SHARED PARTIAL PRODUCTS
  // Output j takes sample 2j+1-t for tap t, which is window element 2j+HIST+1-t.
  // Taps and pre-added samples follow k1 by one register, so a block meets one tap set.
  logic signed [P-1:0][TERMS-1:0][K1_W-1:0] k1_q;
  tap_t [EQ_TAPS-1:0] tap_a2_q;
  tap_t [EQ_TAPS-1:0] tap_b2_q;
  (* keep *) pre_t [WIN-1:0] pre_a2_q;
  (* keep *) pre_t [WIN-1:0] pre_b2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        k1_q[j][t] <= K1_W'($signed(re_a_q[2*j+HIST+1-t]) * $signed(sum_a_q[t]));
        k1_q[j][EQ_TAPS+t] <= K1_W'($signed(re_b_q[2*j+HIST+1-t]) * $signed(sum_b_q[t]));
      end
    end
    tap_a2_q <= tap_a_q;
    tap_b2_q <= tap_b_q;
    pre_a2_q <= pre_a_q;
    pre_b2_q <= pre_b_q;
  end

  // PRODUCTS
  logic [P-1:0][TERMS-1:0][PROD_W-1:0] prod_re_q;
  logic [P-1:0][TERMS-1:0][PROD_W-1:0] prod_im_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        {prod_re_q[j][t], prod_im_q[j][t]} <= mul(tap_a2_q[t], k1_q[j][t], pre_a2_q[2*j+HIST+1-t]);
        {prod_re_q[j][EQ_TAPS+t], prod_im_q[j][EQ_TAPS+t]} <= mul(
            tap_b2_q[t], k1_q[j][EQ_TAPS+t], pre_b2_q[2*j+HIST+1-t]
        );
      end
    end
  end

  // ADDER TREES
  logic [P-1:0][PARTS-1:0][ACC_W-1:0] part_re;
  logic [P-1:0][PARTS-1:0][ACC_W-1:0] part_im;

  for (genvar j = 0; j < P; j++) begin : g_sym
    svl_sum_tree #(
        .N     (TERMS),
        .IN_W  (PROD_W),
        .OUT_W (ACC_W),
        .STAGES(2)
    ) u_tree_re (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_re_q[j]),
        .sum_o(part_re[j])
    );

    svl_sum_tree #(
        .N     (TERMS),
        .IN_W  (PROD_W),
        .OUT_W (ACC_W),
        .STAGES(2)
    ) u_tree_im (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_im_q[j]),
        .sum_o(part_im[j])
    );
  end

  // ROUNDING AND SATURATION
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      y_o[j].re <= round_sat(part_re[j]);
      y_o[j].im <= round_sat(part_im[j]);
    end
  end

  `SVL_ASSERT_INIT(a_two_parts, (TERMS + 15) / 16 == PARTS)

endmodule
