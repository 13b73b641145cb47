// Overlap-save 2x2 filter path of the frequency-domain equalizer.
module svl_fdeq_filt
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter int P = 32,
    localparam int N = frame_len(P),
    localparam int FILTERS = 4,
    localparam int COPIES = 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  smp_t  [   2*P-1:0]                     x_i,
    input  smp_t  [   2*P-1:0]                     y_i,
    input  side_t                                  side_i,
    // active bank, copies for the real and imaginary data
    input  coef_t [COPIES-1:0][FILTERS-1:0][N-1:0] coef_i,
    // spectra at the bin products, natural order
    output coef_t [     N-1:0]                     spec_x_o,
    output coef_t [     N-1:0]                     spec_y_o,
    output logic  [ EXP_W-1:0]                     spec_exp_x_o,
    output logic  [ EXP_W-1:0]                     spec_exp_y_o,
    output side_t                                  spec_side_o,
    // equalized symbols
    output sym_t  [     P-1:0]                     x_o,
    output sym_t  [     P-1:0]                     y_o,
    output side_t                                  side_o
);

  `include "svl_assert.svh"

  localparam int EP = 2 * P;
  localparam int HALF = N / 2;
  localparam int LOG2_N = $clog2(N);
  localparam int LOG2_HALF = LOG2_N - 1;
  localparam int POLS = 2;
  localparam int LAT_FFT = fft_latency(N, 1'b0);
  localparam int LAT_IFFT = fft_latency(HALF, 1'b1) - 1;  // last butterflies feed the output stage
  localparam int STAGE_SPEC = 1 + LAT_FFT;  // register holding the spectra
  localparam int LAT_PROD = 3;
  localparam int LAT_BFP = 2;
  localparam int LAT_OUT = 1;
  localparam int LAT_PAD = LAT_FDEQ - STAGE_SPEC - LAT_PROD - LAT_BFP - LAT_IFFT - LAT_OUT;
  localparam int KEEP = HALF - P;  // first kept output of the inverse
  localparam int PRODUCT_W = 2 * DATA_W;
  localparam int BYTE_W = DATA_W / 2;
  localparam int HI_W = BYTE_W + TW_W;  // high byte of the data times a coefficient
  localparam int LO_W = BYTE_W + 1 + TW_W;  // low byte, taken unsigned
  localparam int ALIGN_GROUP = 16;  // bins per copy of the alignment shifts
  localparam int ALIGN_COPIES = N / ALIGN_GROUP;
  localparam int SUM_W = PRODUCT_W + 3;  // eight products and the rounding constant
  localparam int DEC_W = DATA_W + 5;  // decimated bin after rounding
  localparam int ALIGN_W = 4;  // exponent difference, at most 12
  localparam int OUT_W = ROT_W + 16;
  localparam int OUT_SHIFT = IN_SHIFT - 2 + LOG2_N;  // output gain of 4

  typedef smp_t [EP-1:0] block_t;
  typedef logic [N-1:0][1:0][DATA_W-1:0] points_t;
  typedef logic [HALF-1:0][1:0][DATA_W-1:0] half_t;

  // SIDEBAND
  side_t side_spec;

  svl_pipe #(
      .WIDTH($bits(side_t)),
      .DEPTH(STAGE_SPEC),
      .RESET(1'b1)
  ) u_side_spec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side_i),
      .q_o   (side_spec)
  );

  svl_pipe #(
      .WIDTH($bits(side_t)),
      .DEPTH(LAT_FDEQ - STAGE_SPEC),
      .RESET(1'b1)
  ) u_side_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side_spec),
      .q_o   (side_o)
  );

  assign spec_side_o = side_spec;

  // FRAMES AND FORWARD TRANSFORMS
  block_t  [POLS-1:0]            block_in;
  points_t [POLS-1:0]            spectrum;
  logic    [POLS-1:0][EXP_W-1:0] spectrum_exp;

  assign block_in[0] = x_i;
  assign block_in[1] = y_i;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_forward
    smp_t    [OVERLAP-1:0] history_q;
    smp_t    [      N-1:0] frame_q;
    points_t               frame_points;
    points_t               spectrum_rev;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_q <= '0;
      end else if (side_i.valid) begin
        history_q <= block_in[pol][EP-1-:OVERLAP];
      end
    end

    always_ff @(posedge clk_i) begin
      frame_q <= {block_in[pol], history_q};
    end

    for (genvar n = 0; n < N; n++) begin : g_widen
      assign frame_points[n][1] = {frame_q[n].re, IN_SHIFT'(0)};
      assign frame_points[n][0] = {frame_q[n].im, IN_SHIFT'(0)};
    end

    svl_fft #(
        .N      (N),
        .INVERSE(1'b0)
    ) u_fft (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(frame_points),
        .exp_i ('0),
        .data_o(spectrum_rev),
        .exp_o (spectrum_exp[pol])
    );

    for (genvar k = 0; k < N; k++) begin : g_unscramble
      localparam int REV = bitrev(k, LOG2_N);
      assign spectrum[pol][k] = spectrum_rev[REV];
    end
  end

  assign spec_x_o     = spectrum[0];
  assign spec_y_o     = spectrum[1];
  assign spec_exp_x_o = spectrum_exp[0];
  assign spec_exp_y_o = spectrum_exp[1];

  // EXPONENT ALIGNMENT
  // The polarization with the smaller exponent is shifted toward the larger.
  logic [EXP_W-1:0] exp_max;
  logic [POLS-1:0][EXP_W-1:0] align;
  logic [LAT_PROD-1:0][EXP_W-1:0] exp_q;

  assign exp_max  = (spectrum_exp[0] > spectrum_exp[1]) ? spectrum_exp[0] : spectrum_exp[1];
  assign align[0] = exp_max - spectrum_exp[0];
  assign align[1] = exp_max - spectrum_exp[1];

  always_ff @(posedge clk_i) begin
    exp_q[0] <= exp_max;
    for (int i = 1; i < LAT_PROD; i++) begin
      exp_q[i] <= exp_q[i-1];
    end
  end

  // Each group of bins has its own copy of the shifts, kept apart in
  // synthesis, because one register cannot drive every shifter in a cycle.
  logic [ALIGN_COPIES-1:0][POLS-1:0][ALIGN_W-1:0] align_copy;

  for (genvar g = 0; g < ALIGN_COPIES; g++) begin : g_align
    (* keep *) logic [POLS-1:0][ALIGN_W-1:0] align_q;

    always_ff @(posedge clk_i) begin
      align_q[0] <= ALIGN_W'(align[0]);
      align_q[1] <= ALIGN_W'(align[1]);
    end

    assign align_copy[g] = align_q;
  end

  // BIN PRODUCTS
  // Filter f = 2a + b takes input polarization b to output a. Product 0 is
  // re*re, 1 im*im, 2 re*im and 3 im*re, data first. Each product is formed
  // as the high and the low byte of the data times the coefficient, and the
  // two halves are added in the next stage, because a full 16 x 16 product
  // behind the spectrum and bank registers does not fit one cycle.
  logic [N-1:0][FILTERS-1:0][3:0][HI_W-1:0] hi_q;
  logic [N-1:0][FILTERS-1:0][3:0][LO_W-1:0] lo_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      for (int f = 0; f < FILTERS; f++) begin
        logic signed [HI_W-1:0] data_hi      [2];
        logic signed [LO_W-1:0] data_lo      [2];
        coef_t                  coef_re_data;
        coef_t                  coef_im_data;
        for (int c = 0; c < 2; c++) begin
          data_hi[c] = HI_W'($signed(spectrum[f%POLS][k][c][DATA_W-1:BYTE_W]));
          data_lo[c] = LO_W'($signed({1'b0, spectrum[f%POLS][k][c][BYTE_W-1:0]}));
        end
        coef_re_data = coef_i[0][f][k];
        coef_im_data = coef_i[COPIES-1][f][k];
        hi_q[k][f][0] <= data_hi[1] * HI_W'(coef_re_data.re);
        hi_q[k][f][1] <= data_hi[0] * HI_W'(coef_im_data.im);
        hi_q[k][f][2] <= data_hi[1] * HI_W'(coef_re_data.im);
        hi_q[k][f][3] <= data_hi[0] * HI_W'(coef_im_data.re);
        lo_q[k][f][0] <= data_lo[1] * LO_W'(coef_re_data.re);
        lo_q[k][f][1] <= data_lo[0] * LO_W'(coef_im_data.im);
        lo_q[k][f][2] <= data_lo[1] * LO_W'(coef_re_data.im);
        lo_q[k][f][3] <= data_lo[0] * LO_W'(coef_im_data.re);
      end
    end
  end

  // ALIGNED PRODUCTS
  logic [N-1:0][FILTERS-1:0][3:0][PRODUCT_W-1:0] aligned_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < N; k++) begin
      for (int f = 0; f < FILTERS; f++) begin
        for (int i = 0; i < 4; i++) begin
          logic signed [PRODUCT_W-1:0] full;
          full = (PRODUCT_W'($signed(hi_q[k][f][i])) <<< BYTE_W) +
              PRODUCT_W'($signed(lo_q[k][f][i]));
          aligned_q[k][f][i] <= full >>> align_copy[k/ALIGN_GROUP][f%POLS];
        end
      end
    end
  end

  // SUMS AND DECIMATION
  // Bins k and k + N/2 are added before the one rounding, which gives the
  // even samples of the N-point inverse.
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (TW_FRAC - 1);

  logic [POLS-1:0][HALF-1:0][1:0][DEC_W-1:0] dec_q;

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < POLS; a++) begin
      for (int k = 0; k < HALF; k++) begin
        logic signed [SUM_W-1:0] sum_re;
        logic signed [SUM_W-1:0] sum_im;
        sum_re = ROUND;
        sum_im = ROUND;
        for (int h = 0; h < 2; h++) begin
          for (int b = 0; b < POLS; b++) begin
            logic signed [PRODUCT_W-1:0] term[4];
            for (int i = 0; i < 4; i++) begin
              term[i] = $signed(aligned_q[k+h*HALF][POLS*a+b][i]);
            end
            sum_re = sum_re + SUM_W'(term[0]) - SUM_W'(term[1]);
            sum_im = sum_im + SUM_W'(term[2]) + SUM_W'(term[3]);
          end
        end
        dec_q[a][k][1] <= DEC_W'(sum_re >>> TW_FRAC);
        dec_q[a][k][0] <= DEC_W'(sum_im >>> TW_FRAC);
      end
    end
  end

  // INVERSE TRANSFORMS AND OUTPUT
  sym_t [POLS-1:0][P-1:0] sym_out;

  for (genvar a = 0; a < POLS; a++) begin : g_inverse
    half_t                             dec_points;
    logic  [EXP_W-1:0]                 dec_exp;
    logic  [ HALF-1:0][1:0][ROT_W-1:0] time_rev;
    logic  [EXP_W-1:0]                 time_exp;

    svl_fft_bfp #(
        .N   (HALF),
        .IN_W(DEC_W)
    ) u_bfp (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(dec_q[a]),
        .exp_i (exp_q[LAT_PROD-1]),
        .data_o(dec_points),
        .exp_o (dec_exp)
    );

    svl_fft #(
        .N        (HALF),
        .INVERSE  (1'b1),
        .OPEN_LAST(1'b1)
    ) u_ifft (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(dec_points),
        .exp_i (dec_exp),
        .data_o(time_rev),
        .exp_o (time_exp)
    );

    // LAST BUTTERFLIES AND OUTPUT SCALING
    // The last inverse section is left open and its butterflies share this
    // stage with the scaling. The shift turns left only at very low input
    // levels.
    logic signed [  7:0] out_shift;
    sym_t        [P-1:0] out_d;
    sym_t        [P-1:0] out_q;

    assign out_shift = 8'(OUT_SHIFT) - 8'(time_exp);

    for (genvar j = 0; j < P; j++) begin : g_keep
      localparam int REV = bitrev(KEEP + j, LOG2_HALF);

      always_comb begin
        logic signed [OUT_W-1:0] value;
        logic signed [OUT_W-1:0] scaled;
        logic signed [SYM_W-1:0] result [2];
        for (int c = 0; c < 2; c++) begin
          value = OUT_W'($signed(time_rev[REV][c]));
          if (out_shift > 0) begin
            scaled = (value + (OUT_W'(1) <<< (out_shift - 1))) >>> out_shift;
          end else begin
            scaled = value <<< (-out_shift);
          end
          if (scaled > OUT_W'(2047)) result[c] = 12'sd2047;
          else if (scaled < -OUT_W'(2048)) result[c] = -12'sd2048;
          else result[c] = scaled[SYM_W-1:0];
        end
        out_d[j].re = result[1];
        out_d[j].im = result[0];
      end
    end

    always_ff @(posedge clk_i) begin
      out_q <= out_d;
    end

    svl_pipe #(
        .WIDTH($bits(out_q)),
        .DEPTH(LAT_PAD)
    ) u_pad (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (out_q),
        .q_o   (sym_out[a])
    );
  end

  assign x_o = sym_out[0];
  assign y_o = sym_out[1];

  // ASSERTIONS
  `SVL_ASSERT_INIT(a_build, P == 32 || P == 96)
  `SVL_ASSERT_INIT(a_latency, LAT_PAD >= 0)
  `SVL_ASSERT_INIT(a_keep, KEEP == OVERLAP / 2)
  `SVL_ASSERT(a_align_range, side_spec.valid |-> align[0] <= EXP_W'(12) && align[1] <= EXP_W'(12),
              clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_out_known, side_o.valid ? {x_o, y_o} : '0, clk_i, rst_ni)

endmodule
