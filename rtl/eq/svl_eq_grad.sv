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

  localparam int TERMS = 2 * EP4;  // two real products per symbol and part

  // Each part of e * conj(x) is two real products, re = e.re*x.re + e.im*x.im and
  // im = e.im*x.re - e.re*x.im. The products are registered on their own and the adder
  // trees take their sums, with -e.re prepared in the error register.
  typedef struct packed {
    logic signed [SYM_W:0] neg_re;
    logic signed [SYM_W:0] re;
    logic signed [SYM_W:0] im;
  } err_t;

  function automatic logic [GPROD_W-1:0] mul(logic signed [SYM_W:0] e, logic signed [7:0] x);
    logic signed [GPROD_W-1:0] full;
    full = e * x;
    return full;
  endfunction

  // SAMPLE SELECTION
  // Symbol 4i+c reads window elements 8i+2c to 8i+2c+14, and tap t takes element 8i+2c+14-t.
  (* keep *) smp8_t [1:0][EP4-1:0][SLICE-1:0] slice_a_q;  // one copy per part of the product
  (* keep *) smp8_t [1:0][EP4-1:0][SLICE-1:0] slice_b_q;
  (* keep *) err_t [EP4-1:0] err_a_q;  // one copy per filter
  (* keep *) err_t [EP4-1:0] err_b_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP4; i++) begin
      for (int t = 0; t < SLICE; t++) begin
        case (phase_i)
          2'd0: begin
            slice_a_q[0][i][t] <= a_i[8*i+14-t];
            slice_a_q[1][i][t] <= a_i[8*i+14-t];
            slice_b_q[0][i][t] <= b_i[8*i+14-t];
            slice_b_q[1][i][t] <= b_i[8*i+14-t];
          end
          2'd1: begin
            slice_a_q[0][i][t] <= a_i[8*i+16-t];
            slice_a_q[1][i][t] <= a_i[8*i+16-t];
            slice_b_q[0][i][t] <= b_i[8*i+16-t];
            slice_b_q[1][i][t] <= b_i[8*i+16-t];
          end
          2'd2: begin
            slice_a_q[0][i][t] <= a_i[8*i+18-t];
            slice_a_q[1][i][t] <= a_i[8*i+18-t];
            slice_b_q[0][i][t] <= b_i[8*i+18-t];
            slice_b_q[1][i][t] <= b_i[8*i+18-t];
          end
          default: begin
            slice_a_q[0][i][t] <= a_i[8*i+20-t];
            slice_a_q[1][i][t] <= a_i[8*i+20-t];
            slice_b_q[0][i][t] <= b_i[8*i+20-t];
            slice_b_q[1][i][t] <= b_i[8*i+20-t];
          end
        endcase
      end
    end
    for (int i = 0; i < EP4; i++) begin
      err_a_q[i].neg_re <= -(SYM_W + 1)'(err_i[i].re);
      err_a_q[i].re     <= (SYM_W + 1)'(err_i[i].re);
      err_a_q[i].im     <= (SYM_W + 1)'(err_i[i].im);
      err_b_q[i].neg_re <= -(SYM_W + 1)'(err_i[i].re);
      err_b_q[i].re     <= (SYM_W + 1)'(err_i[i].re);
      err_b_q[i].im     <= (SYM_W + 1)'(err_i[i].im);
    end
  end

  // PRODUCTS
  // Tap-major so that each tap's terms sit together for the tree.
  logic [EQ_TAPS-1:0][TERMS-1:0][GPROD_W-1:0] prod_a_re_q;
  logic [EQ_TAPS-1:0][TERMS-1:0][GPROD_W-1:0] prod_a_im_q;
  logic [EQ_TAPS-1:0][TERMS-1:0][GPROD_W-1:0] prod_b_re_q;
  logic [EQ_TAPS-1:0][TERMS-1:0][GPROD_W-1:0] prod_b_im_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < EQ_TAPS; t++) begin
      for (int i = 0; i < EP4; i++) begin
        prod_a_re_q[t][2*i]   <= mul(err_a_q[i].re, slice_a_q[0][i][t].re);
        prod_a_re_q[t][2*i+1] <= mul(err_a_q[i].im, slice_a_q[0][i][t].im);
        prod_a_im_q[t][2*i]   <= mul(err_a_q[i].im, slice_a_q[1][i][t].re);
        prod_a_im_q[t][2*i+1] <= mul(err_a_q[i].neg_re, slice_a_q[1][i][t].im);
        prod_b_re_q[t][2*i]   <= mul(err_b_q[i].re, slice_b_q[0][i][t].re);
        prod_b_re_q[t][2*i+1] <= mul(err_b_q[i].im, slice_b_q[0][i][t].im);
        prod_b_im_q[t][2*i]   <= mul(err_b_q[i].im, slice_b_q[1][i][t].re);
        prod_b_im_q[t][2*i+1] <= mul(err_b_q[i].neg_re, slice_b_q[1][i][t].im);
      end
    end
  end

  // ADDER TREES
  for (genvar t = 0; t < EQ_TAPS; t++) begin : g_tap
    svl_sum_tree #(
        .N     (TERMS),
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
        .N     (TERMS),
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
        .N     (TERMS),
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
        .N     (TERMS),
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

  `SVL_ASSERT_INIT(a_tree_depth, TERMS <= 4 ** STAGES)

endmodule
