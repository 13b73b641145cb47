// Per-bin coefficient multiply of one polarization.
module svl_cd_cmul
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter int N = 128
) (
    input  logic                                 clk_i,
    input  logic  [    N-1:0][  1:0][DATA_W-1:0] data_i,  // natural bin order
    input  coef_t [      1:0][N-1:0]             coef_i,  // copies for the real and imaginary data
    input  logic  [EXP_W-1:0]                    exp_i,
    output logic  [    N-1:0][  1:0][ ROT_W-1:0] data_o,
    output logic  [EXP_W-1:0]                    exp_o
);

  localparam int CPROD_W = DATA_W + TW_W;
  localparam int HALF_W = DATA_W / 2;
  localparam int HI_W = HALF_W + TW_W;  // high half of the data times a coefficient
  localparam int LO_W = HALF_W + 1 + TW_W;  // low half, taken unsigned
  localparam logic signed [CPROD_W:0] ROUND = 1 << (TW_FRAC - 1);

  // PRODUCTS
  // Each product is taken as two half-width products, high and low byte of the
  // data, and their sum is left to the next stage. A full 16 x 16 product behind
  // the shared coefficient registers does not fit one cycle.
  logic [N-1:0][3:0][ HI_W-1:0] hi_q;  // re*re, im*im, re*im, im*re
  logic [N-1:0][3:0][ LO_W-1:0] lo_q;
  logic [N-1:0][1:0][ROT_W-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      logic signed [HI_W-1:0] data_hi[2];
      logic signed [LO_W-1:0] data_lo[2];
      logic signed [HI_W-1:0] coef_hi[2] [2];  // copy, then real or imaginary part
      logic signed [LO_W-1:0] coef_lo[2] [2];
      for (int c = 0; c < 2; c++) begin
        data_hi[c] = HI_W'($signed(data_i[k][c][DATA_W-1:HALF_W]));
        data_lo[c] = LO_W'($signed({1'b0, data_i[k][c][HALF_W-1:0]}));
      end
      for (int c = 0; c < 2; c++) begin
        coef_hi[c][1] = HI_W'(coef_i[c][k].re);
        coef_hi[c][0] = HI_W'(coef_i[c][k].im);
        coef_lo[c][1] = LO_W'(coef_i[c][k].re);
        coef_lo[c][0] = LO_W'(coef_i[c][k].im);
      end
      hi_q[k][0] <= data_hi[1] * coef_hi[1][1];
      hi_q[k][1] <= data_hi[0] * coef_hi[0][0];
      hi_q[k][2] <= data_hi[1] * coef_hi[1][0];
      hi_q[k][3] <= data_hi[0] * coef_hi[0][1];
      lo_q[k][0] <= data_lo[1] * coef_lo[1][1];
      lo_q[k][1] <= data_lo[0] * coef_lo[0][0];
      lo_q[k][2] <= data_lo[1] * coef_lo[1][0];
      lo_q[k][3] <= data_lo[0] * coef_lo[0][1];
    end
  end

  // SUMS
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      logic signed [CPROD_W:0] prod[4];
      logic signed [CPROD_W:0] sum_re;
      logic signed [CPROD_W:0] sum_im;
      for (int i = 0; i < 4; i++) begin
        prod[i] = ((CPROD_W + 1)'($signed(hi_q[k][i])) <<< HALF_W) +
            (CPROD_W + 1)'($signed(lo_q[k][i]));
      end
      sum_re = prod[0] - prod[1] + ROUND;
      sum_im = prod[2] + prod[3] + ROUND;
      sum_q[k][1] <= ROT_W'(sum_re >>> TW_FRAC);
      sum_q[k][0] <= ROT_W'(sum_im >>> TW_FRAC);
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
