// One radix-2^2 DIF section with its twiddle rotation.
module svl_fft_section
  import svl_fft_pkg::*;
#(
    parameter int N = 128,
    parameter int GROUP = 128,
    parameter bit INVERSE = 1'b0,
    parameter bit OPEN = 1'b0,  // butterflies left unregistered, for a group of 2 or 4
    localparam int LAT = (GROUP > 4) ? 3 : (OPEN ? 0 : 1)
) (
    input  logic                              clk_i,
    input  logic                              en_i,    // holds every register when low
    input  logic [    N-1:0][1:0][DATA_W-1:0] data_i,  // [1] real, [0] imaginary
    input  logic [EXP_W-1:0]                  exp_i,
    output logic [    N-1:0][1:0][ ROT_W-1:0] data_o,
    output logic [EXP_W-1:0]                  exp_o
);

  `include "svl_assert.svh"

  localparam int QUARTER = GROUP / 4;
  localparam logic signed [PROD_W:0] ROUND = 1 << (TW_FRAC - 1);

  // position q of a group carries frequency residue R[q] = 0, 2, 1, 3
  function automatic int residue(int q);
    return (q == 1) ? 2 : (q == 2) ? 1 : q;
  endfunction

  typedef logic [N-1:0][TW_W-1:0] table_t;

  function automatic table_t twiddle_table(bit sine);
    table_t result;
    for (int p = 0; p < N; p++) begin
      int index;
      index = (p % QUARTER) * residue((p % GROUP) / QUARTER) * (TW_TABLE / GROUP);
      result[p] = sine ? tw_sin(index) : tw_cos(index);
    end
    return result;
  endfunction

  // BUTTERFLIES
  logic [N-1:0][1:0][BFLY_W-1:0] bfly_d;
  logic [N-1:0][1:0][BFLY_W-1:0] bfly;  // registered unless open

  if (GROUP == 2) begin : g_radix2
    always_comb begin
      logic signed [BFLY_W-1:0] a0;
      logic signed [BFLY_W-1:0] a1;
      for (int base = 0; base < N; base += 2) begin
        for (int c = 0; c < 2; c++) begin
          a0 = BFLY_W'($signed(data_i[base][c]));
          a1 = BFLY_W'($signed(data_i[base+1][c]));
          bfly_d[base][c] = a0 + a1;
          bfly_d[base+1][c] = a0 - a1;
        end
      end
    end
  end else begin : g_radix4
    always_comb begin
      logic signed [BFLY_W-1:0] a[4][2];
      logic signed [BFLY_W-1:0] b0[2];
      logic signed [BFLY_W-1:0] b1[2];
      logic signed [BFLY_W-1:0] b2[2];
      logic signed [BFLY_W-1:0] b3[2];
      logic signed [BFLY_W-1:0] diff[2];
      int p0;
      for (int base = 0; base < N; base += GROUP) begin
        for (int n2 = 0; n2 < QUARTER; n2++) begin
          p0 = base + n2;
          for (int q = 0; q < 4; q++) begin
            for (int c = 0; c < 2; c++) begin
              a[q][c] = BFLY_W'($signed(data_i[p0+q*QUARTER][c]));
            end
          end

          for (int c = 0; c < 2; c++) begin
            b0[c]   = a[0][c] + a[2][c];
            b2[c]   = a[0][c] - a[2][c];
            b1[c]   = a[1][c] + a[3][c];
            diff[c] = a[1][c] - a[3][c];
          end

          // -j maps (re, im) to (im, -re), +j to (-im, re)
          if (INVERSE) begin
            b3[1] = -diff[0];
            b3[0] = diff[1];
          end else begin
            b3[1] = diff[0];
            b3[0] = -diff[1];
          end

          for (int c = 0; c < 2; c++) begin
            bfly_d[p0][c] = b0[c] + b1[c];
            bfly_d[p0+QUARTER][c] = b0[c] - b1[c];
            bfly_d[p0+2*QUARTER][c] = b2[c] + b3[c];
            bfly_d[p0+3*QUARTER][c] = b2[c] - b3[c];
          end
        end
      end
    end
  end

  if (LAT == 0) begin : g_open
    assign bfly = bfly_d;
  end else begin : g_hold
    logic [N-1:0][1:0][BFLY_W-1:0] bfly_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        bfly_q <= bfly_d;
      end
    end

    assign bfly = bfly_q;
  end

  // ROTATION
  if (LAT <= 1) begin : g_plain
    always_comb begin
      for (int p = 0; p < N; p++) begin
        for (int c = 0; c < 2; c++) begin
          data_o[p][c] = ROT_W'($signed(bfly[p][c]));
        end
      end
    end
  end else begin : g_rotate
    localparam table_t TW_COS = twiddle_table(1'b0);
    localparam table_t TW_SIN = twiddle_table(1'b1);

    logic [N-1:0][3:0][PROD_W-1:0] prod_q;  // re*cos, im*sin, im*cos, re*sin
    logic [N-1:0][1:0][ ROT_W-1:0] rot_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int p = 0; p < N; p++) begin
          logic signed [PROD_W-1:0] re;
          logic signed [PROD_W-1:0] im;
          logic signed [PROD_W-1:0] cosine;
          logic signed [PROD_W-1:0] sine;
          re = PROD_W'($signed(bfly[p][1]));
          im = PROD_W'($signed(bfly[p][0]));
          cosine = PROD_W'($signed(TW_COS[p]));
          sine = PROD_W'($signed(TW_SIN[p]));
          prod_q[p][0] <= re * cosine;
          prod_q[p][1] <= im * sine;
          prod_q[p][2] <= im * cosine;
          prod_q[p][3] <= re * sine;
        end
      end
    end

    // The bits above ROT_W only repeat the sign, because a rotation keeps
    // the magnitude.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int p = 0; p < N; p++) begin
          logic signed [PROD_W:0] sum_re;
          logic signed [PROD_W:0] sum_im;
          if (INVERSE) begin
            sum_re = (PROD_W + 1)'($signed(prod_q[p][0])) - (PROD_W + 1)'($signed(prod_q[p][1]));
            sum_im = (PROD_W + 1)'($signed(prod_q[p][2])) + (PROD_W + 1)'($signed(prod_q[p][3]));
          end else begin
            sum_re = (PROD_W + 1)'($signed(prod_q[p][0])) + (PROD_W + 1)'($signed(prod_q[p][1]));
            sum_im = (PROD_W + 1)'($signed(prod_q[p][2])) - (PROD_W + 1)'($signed(prod_q[p][3]));
          end
          sum_re = sum_re + ROUND;
          sum_im = sum_im + ROUND;
          rot_q[p][1] <= sum_re[TW_FRAC+:ROT_W];
          rot_q[p][0] <= sum_im[TW_FRAC+:ROT_W];
        end
      end
    end

    assign data_o = rot_q;
  end

  // EXPONENT
  if (LAT == 0) begin : g_exp_open
    assign exp_o = exp_i;
  end else begin : g_exp_pipe
    logic [LAT-1:0][EXP_W-1:0] exp_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        exp_q[0] <= exp_i;
        for (int i = 1; i < LAT; i++) begin
          exp_q[i] <= exp_q[i-1];
        end
      end
    end

    assign exp_o = exp_q[LAT-1];
  end

  `SVL_ASSERT_INIT(a_group, GROUP >= 2 && GROUP <= N && (N % GROUP) == 0)
  `SVL_ASSERT_INIT(a_open, !OPEN || GROUP <= 4)

endmodule
