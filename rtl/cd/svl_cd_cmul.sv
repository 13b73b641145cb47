// Per-bin coefficient multiply of one polarization.
module svl_cd_cmul
  import svl_pkg::*;
  import svl_cd_pkg::*;
#(
    parameter int N = 128
) (
    input  logic                               clk_i,
    input  logic  [    N-1:0][1:0][DATA_W-1:0] data_i,  // natural bin order
    input  coef_t [    N-1:0]                  coef_i,
    input  logic  [EXP_W-1:0]                  exp_i,
    output logic  [    N-1:0][1:0][ ROT_W-1:0] data_o,
    output logic  [EXP_W-1:0]                  exp_o
);

  localparam int CPROD_W = DATA_W + TW_W;
  localparam logic signed [CPROD_W:0] ROUND = 1 << (TW_FRAC - 1);

  // PRODUCTS
  logic [N-1:0][3:0][CPROD_W-1:0] prod_q;  // re*re, im*im, re*im, im*re
  logic [N-1:0][1:0][  ROT_W-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      logic signed [CPROD_W-1:0] data_re;
      logic signed [CPROD_W-1:0] data_im;
      logic signed [CPROD_W-1:0] coef_re;
      logic signed [CPROD_W-1:0] coef_im;
      data_re = CPROD_W'($signed(data_i[k][1]));
      data_im = CPROD_W'($signed(data_i[k][0]));
      coef_re = CPROD_W'(coef_i[k].re);
      coef_im = CPROD_W'(coef_i[k].im);
      prod_q[k][0] <= data_re * coef_re;
      prod_q[k][1] <= data_im * coef_im;
      prod_q[k][2] <= data_re * coef_im;
      prod_q[k][3] <= data_im * coef_re;
    end
  end

  // SUMS
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      logic signed [CPROD_W:0] sum_re;
      logic signed [CPROD_W:0] sum_im;
      sum_re = (CPROD_W + 1)'($signed(prod_q[k][0])) - (CPROD_W + 1)'($signed(prod_q[k][1]));
      sum_im = (CPROD_W + 1)'($signed(prod_q[k][2])) + (CPROD_W + 1)'($signed(prod_q[k][3]));
      sum_re = sum_re + ROUND;
      sum_im = sum_im + ROUND;
      sum_q[k][1] <= sum_re[TW_FRAC+:ROT_W];
      sum_q[k][0] <= sum_im[TW_FRAC+:ROT_W];
    end
  end

  assign data_o = sum_q;

  svl_pipe #(
      .WIDTH(EXP_W),
      .DEPTH(2)
  ) u_exp_pipe (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (exp_i),
      .q_o   (exp_o)
  );

endmodule
