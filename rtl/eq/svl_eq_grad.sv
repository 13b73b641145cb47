// Block gradient of one butterfly output: error times conjugated 8-bit input, per tap.
module svl_eq_grad
  import svl_pkg::*;
  import svl_eq_pkg::*;
#(
    parameter  int P   = 32,
    localparam int WIN = 2 * P + HIST,
    localparam int EP4 = P / 4
) (
    input  logic                clk_i,
    input  smp8_t [    WIN-1:0] a_i,       // delay-line window of the first input
    input  smp8_t [    WIN-1:0] b_i,
    input  sym_t  [    EP4-1:0] err_i,     // element i belongs to symbol 4i + phase_i
    input  logic  [        1:0] phase_i,
    output grad_t [EQ_TAPS-1:0] grad_a_o,
    output grad_t [EQ_TAPS-1:0] grad_b_o
);

  `include "svl_assert.svh"

  localparam int STAGES = 3;
  localparam int SLICE = EQ_TAPS;  // window samples seen by one symbol

  function automatic logic [GPROD_W-1:0] mul_re(sym_t e, smp8_t x);
    logic signed [GPROD_W-1:0] full;
    full = $signed(e.re) * $signed(x.re) + $signed(e.im) * $signed(x.im);
    return full;
  endfunction

  function automatic logic [GPROD_W-1:0] mul_im(sym_t e, smp8_t x);
    logic signed [GPROD_W-1:0] full;
    full = $signed(e.im) * $signed(x.re) - $signed(e.re) * $signed(x.im);
    return full;
  endfunction

  // SAMPLE SELECTION
  // Symbol 4i+c reads window elements 8i+2c to 8i+2c+14, and tap t takes element 8i+2c+14-t.
  smp8_t [EP4-1:0][SLICE-1:0] slice_a_q;
  smp8_t [EP4-1:0][SLICE-1:0] slice_b_q;
  sym_t  [EP4-1:0]            err_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP4; i++) begin
      for (int t = 0; t < SLICE; t++) begin
        case (phase_i)
          2'd0: begin
            slice_a_q[i][t] <= a_i[8*i+14-t];
            slice_b_q[i][t] <= b_i[8*i+14-t];
          end
          2'd1: begin
            slice_a_q[i][t] <= a_i[8*i+16-t];
            slice_b_q[i][t] <= b_i[8*i+16-t];
          end
          2'd2: begin
            slice_a_q[i][t] <= a_i[8*i+18-t];
            slice_b_q[i][t] <= b_i[8*i+18-t];
          end
          default: begin
            slice_a_q[i][t] <= a_i[8*i+20-t];
            slice_b_q[i][t] <= b_i[8*i+20-t];
          end
        endcase
      end
    end
    err_q <= err_i;
  end

  // PRODUCTS
  // Tap-major so that each tap's P/4 terms sit together for the tree.
  logic [EQ_TAPS-1:0][EP4-1:0][GPROD_W-1:0] prod_a_re_q;
  logic [EQ_TAPS-1:0][EP4-1:0][GPROD_W-1:0] prod_a_im_q;
  logic [EQ_TAPS-1:0][EP4-1:0][GPROD_W-1:0] prod_b_re_q;
  logic [EQ_TAPS-1:0][EP4-1:0][GPROD_W-1:0] prod_b_im_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < EQ_TAPS; t++) begin
      for (int i = 0; i < EP4; i++) begin
        prod_a_re_q[t][i] <= mul_re(err_q[i], slice_a_q[i][t]);
        prod_a_im_q[t][i] <= mul_im(err_q[i], slice_a_q[i][t]);
        prod_b_re_q[t][i] <= mul_re(err_q[i], slice_b_q[i][t]);
        prod_b_im_q[t][i] <= mul_im(err_q[i], slice_b_q[i][t]);
      end
    end
  end

  // ADDER TREES
  for (genvar t = 0; t < EQ_TAPS; t++) begin : g_tap
    svl_sum_tree #(
        .N     (EP4),
        .IN_W  (GPROD_W),
        .OUT_W (GRAD_W),
        .STAGES(STAGES)
    ) u_a_re (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_a_re_q[t]),
        .sum_o(grad_a_o[t].re)
    );

    svl_sum_tree #(
        .N     (EP4),
        .IN_W  (GPROD_W),
        .OUT_W (GRAD_W),
        .STAGES(STAGES)
    ) u_a_im (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_a_im_q[t]),
        .sum_o(grad_a_o[t].im)
    );

    svl_sum_tree #(
        .N     (EP4),
        .IN_W  (GPROD_W),
        .OUT_W (GRAD_W),
        .STAGES(STAGES)
    ) u_b_re (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_b_re_q[t]),
        .sum_o(grad_b_o[t].re)
    );

    svl_sum_tree #(
        .N     (EP4),
        .IN_W  (GPROD_W),
        .OUT_W (GRAD_W),
        .STAGES(STAGES)
    ) u_b_im (
        .clk_i(clk_i),
        .en_i (1'b1),
        .d_i  (prod_b_im_q[t]),
        .sum_o(grad_b_o[t].im)
    );
  end

  `SVL_ASSERT_INIT(a_tree_depth, EP4 <= 4 ** STAGES)

endmodule
