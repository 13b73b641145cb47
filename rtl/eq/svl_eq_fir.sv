// One lane group of a butterfly output: two 15-tap T/2 filters summed into SYMS symbols.
module svl_eq_fir
  import svl_pkg::*;
  import svl_eq_pkg::*;
#(
    parameter  int SYMS = 16,
    localparam int WIN  = 2 * SYMS + HIST
) (
    input  logic               clk_i,
    input  smp_t [    WIN-1:0] a_i,      // window of the first input, oldest first
    input  smp_t [    WIN-1:0] b_i,
    input  tap_t [EQ_TAPS-1:0] tap_a_i,
    input  tap_t [EQ_TAPS-1:0] tap_b_i,
    output sym_t [   SYMS-1:0] y_o
);

  `include "svl_assert.svh"

  localparam int TERMS = 2 * EQ_TAPS;
  localparam int PARTS = 2;  // partial sums left by the tree
  localparam int ROUND_W = ACC_W - OUT_SHIFT;

  // Three multiplies per complex product: k = hr*(xr+xi) is shared by both parts,
  // re = k - xi*(hr+hi) and im = k + xr*(hi-hr), which equal the four-multiply results
  // exactly. k carries the rounding constant of both parts.
  localparam int K_W = TAP_W + SMP_W + 1;
  localparam int ROUND = 1 << (PROD_SHIFT - 1);

  typedef struct packed {
    logic signed [TAP_W:0] sum;   // hr + hi
    logic signed [TAP_W:0] diff;  // hi - hr
  } tap_pre_t;

  function automatic tap_pre_t tap_pre(tap_t h);
    tap_pre_t r;
    r.sum  = (TAP_W + 1)'($signed(h.re)) + (TAP_W + 1)'($signed(h.im));
    r.diff = (TAP_W + 1)'($signed(h.im)) - (TAP_W + 1)'($signed(h.re));
    return r;
  endfunction

  function automatic logic [2*PROD_W-1:0] mul(tap_pre_t h_pre, logic signed [K_W-1:0] k, smp_t x);
    logic signed [K_W:0] re;
    logic signed [K_W:0] im;
    re = k - $signed(x.im) * h_pre.sum;
    im = k + $signed(x.re) * h_pre.diff;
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

  // SAMPLE SUMS
  // Every lane group and both filters of the butterfly register their own copy of the
  // window and taps, and every product its own copy of the sample it multiplies, so no
  // two products share the recoding of a sample. The attribute keeps the copies apart.
  (* keep *) tap_t [EQ_TAPS-1:0] tap_a_q;
  (* keep *) tap_t [EQ_TAPS-1:0] tap_b_q;
  (* keep *) smp_t [WIN-1:0] win_a_q;
  (* keep *) smp_t [WIN-1:0] win_b_q;
  (* keep *) logic signed [SYMS-1:0][EQ_TAPS-1:0][SMP_W:0] sum_a_q;  // xr + xi, per product
  (* keep *) logic signed [SYMS-1:0][EQ_TAPS-1:0][SMP_W:0] sum_b_q;

  // Output j takes sample 2j+1-t for tap t, which is window element 2j+HIST+1-t.
  always_ff @(posedge clk_i) begin
    tap_a_q <= tap_a_i;
    tap_b_q <= tap_b_i;
    win_a_q <= a_i;
    win_b_q <= b_i;
    for (int j = 0; j < SYMS; j++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        sum_a_q[j][t] <= (SMP_W + 1)'($signed(
            a_i[2*j+HIST+1-t].re
        )) + (SMP_W + 1)'($signed(
            a_i[2*j+HIST+1-t].im
        ));
        sum_b_q[j][t] <= (SMP_W + 1)'($signed(
            b_i[2*j+HIST+1-t].re
        )) + (SMP_W + 1)'($signed(
            b_i[2*j+HIST+1-t].im
        ));
      end
    end
  end

  // SHARED PARTIAL PRODUCTS
  // Tap sums and samples follow k by one register, so a block meets one tap set.
  logic signed [SYMS-1:0][TERMS-1:0][K_W-1:0] k_q;
  (* keep *) tap_pre_t [EQ_TAPS-1:0] tap_a2_q;
  (* keep *) tap_pre_t [EQ_TAPS-1:0] tap_b2_q;
  (* keep *) smp_t [SYMS-1:0][EQ_TAPS-1:0] x_a2_q;  // one copy per product
  (* keep *) smp_t [SYMS-1:0][EQ_TAPS-1:0] x_b2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SYMS; j++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        k_q[j][t] <= K_W'($signed(tap_a_q[t].re) * $signed(sum_a_q[j][t]) + ROUND);
        k_q[j][EQ_TAPS+t] <= K_W'($signed(tap_b_q[t].re) * $signed(sum_b_q[j][t]) + ROUND);
        x_a2_q[j][t] <= win_a_q[2*j+HIST+1-t];
        x_b2_q[j][t] <= win_b_q[2*j+HIST+1-t];
      end
    end
    for (int t = 0; t < EQ_TAPS; t++) begin
      tap_a2_q[t] <= tap_pre(tap_a_q[t]);
      tap_b2_q[t] <= tap_pre(tap_b_q[t]);
    end
  end

  // PRODUCTS
  logic [SYMS-1:0][TERMS-1:0][PROD_W-1:0] prod_re_q;
  logic [SYMS-1:0][TERMS-1:0][PROD_W-1:0] prod_im_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SYMS; j++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        {prod_re_q[j][t], prod_im_q[j][t]} <= mul(tap_a2_q[t], k_q[j][t], x_a2_q[j][t]);
        {prod_re_q[j][EQ_TAPS+t], prod_im_q[j][EQ_TAPS+t]} <= mul(
            tap_b2_q[t], k_q[j][EQ_TAPS+t], x_b2_q[j][t]
        );
      end
    end
  end

  // ADDER TREES
  logic [SYMS-1:0][PARTS-1:0][ACC_W-1:0] part_re;
  logic [SYMS-1:0][PARTS-1:0][ACC_W-1:0] part_im;

  for (genvar j = 0; j < SYMS; j++) begin : g_sym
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
    for (int j = 0; j < SYMS; j++) begin
      y_o[j].re <= round_sat(part_re[j]);
      y_o[j].im <= round_sat(part_im[j]);
    end
  end

  `SVL_ASSERT_INIT(a_two_parts, (TERMS + 15) / 16 == PARTS)

endmodule
