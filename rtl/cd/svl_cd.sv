// Overlap-save chromatic dispersion compensation for both polarizations.
module svl_cd
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter int P = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  cfg_cd_t               cfg_i,
    input  smp_t    [    2*P-1:0] x_i,
    input  smp_t    [    2*P-1:0] y_i,
    input  side_t                 side_i,
    output smp_t    [    2*P-1:0] x_o,
    output smp_t    [    2*P-1:0] y_o,
    output side_t                 side_o,
    // coefficient port
    input  logic                  coef_we_i,
    input  logic                  coef_bank_i,
    input  logic    [COEF_AW-1:0] coef_addr_i,
    input  coef_t                 coef_wdata_i,
    output coef_t                 coef_rdata_o,
    output logic                  bank_use_o
);

  `include "svl_assert.svh"

  localparam int EP = 2 * P;
  localparam int N = frame_len(P);
  localparam int LOG2_N = $clog2(N);
  localparam int POLS = 2;
  localparam int LAT_FFT = 18;
  localparam int LAT_CMUL = 4;
  localparam int LAT_IFFT = 16;
  localparam int STAGE_CMUL = 1 + LAT_FFT;  // register holding the frame at the multiplier
  localparam int OUT_SHIFT = IN_SHIFT + LOG2_N;

  typedef smp_t [EP-1:0] block_t;
  typedef logic [N-1:0][1:0][DATA_W-1:0] points_t;

  // SIDEBAND
  side_t side_cmul;  // frame one cycle before the multiplier

  svl_pipe #(
      .WIDTH($bits(side_t)),
      .DEPTH(STAGE_CMUL - 1),
      .RESET(1'b1)
  ) u_side_head (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side_i),
      .q_o   (side_cmul)
  );

  svl_pipe #(
      .WIDTH($bits(side_t)),
      .DEPTH(LAT_CD - STAGE_CMUL + 1),
      .RESET(1'b1)
  ) u_side_tail (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side_cmul),
      .q_o   (side_o)
  );

  // WORKING CONFIGURATION
  logic epoch_q;
  logic primed_q;
  logic cfg_load;

  assign cfg_load = side_cmul.valid && (!primed_q || (side_cmul.epoch != epoch_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= 1'b0;
      primed_q <= 1'b0;
    end else if (cfg_load) begin
      epoch_q  <= side_cmul.epoch;
      primed_q <= 1'b1;
    end
  end

  // COEFFICIENT BANKS
  coef_t [2*POLS-1:0][N-1:0] coef;  // copies by polarization, then real or imaginary data

  svl_cd_coef #(
      .N     (N),
      .COPIES(2 * POLS)
  ) u_coef (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (coef_we_i),
      .bank_i       (coef_bank_i),
      .addr_i       (coef_addr_i),
      .wdata_i      (coef_wdata_i),
      .rdata_o      (coef_rdata_o),
      .load_i       (cfg_load),
      .load_bank_i  (cfg_i.bank),
      .load_bypass_i(cfg_i.bypass),
      .bank_use_o   (bank_use_o),
      .coef_o       (coef)
  );

  // POLARIZATIONS
  block_t [POLS-1:0] block_in;
  block_t [POLS-1:0] block_out;

  assign block_in[0] = x_i;
  assign block_in[1] = y_i;
  assign x_o = block_out[0];
  assign y_o = block_out[1];

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol

    // FRAME
    smp_t    [OVERLAP-1:0] history_q;
    smp_t    [      N-1:0] frame_q;
    points_t               frame_points;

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

    // FORWARD TRANSFORM
    points_t             spectrum_rev;
    points_t             spectrum;
    logic    [EXP_W-1:0] spectrum_exp;

    svl_fft #(
        .N      (N),
        .INVERSE(1'b0)
    ) u_fft (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(frame_points),
        .exp_i ('0),
        .data_o(spectrum_rev),
        .exp_o (spectrum_exp)
    );

    for (genvar k = 0; k < N; k++) begin : g_unscramble
      assign spectrum[k] = spectrum_rev[bitrev(k, LOG2_N)];
    end

    // COEFFICIENT MULTIPLY
    logic    [    N-1:0][1:0][ROT_W-1:0] product;
    logic    [EXP_W-1:0]                 product_exp;
    points_t                             filtered;
    logic    [EXP_W-1:0]                 filtered_exp;

    svl_cd_cmul #(
        .N(N)
    ) u_cmul (
        .clk_i (clk_i),
        .data_i(spectrum),
        .coef_i(coef[2*pol+:2]),
        .exp_i (spectrum_exp),
        .data_o(product),
        .exp_o (product_exp)
    );

    svl_fft_bfp #(
        .N(N)
    ) u_bfp (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(product),
        .exp_i (product_exp),
        .data_o(filtered),
        .exp_o (filtered_exp)
    );

    // INVERSE TRANSFORM
    logic [    N-1:0][1:0][ROT_W-1:0] time_rev;
    logic [EXP_W-1:0]                 time_exp;

    svl_fft #(
        .N      (N),
        .INVERSE(1'b1)
    ) u_ifft (
        .clk_i (clk_i),
        .en_i  (1'b1),
        .data_i(filtered),
        .exp_i (filtered_exp),
        .data_o(time_rev),
        .exp_o (time_exp)
    );

    // OUTPUT SCALING
    // Shift right by IN_SHIFT + log2(N) - E. A negative amount only arises
    // with coefficients far above unity and then saturates.
    logic signed [7:0] out_shift;
    block_t            out_d;
    block_t            out_q;

    assign out_shift = 8'(OUT_SHIFT) - 8'(time_exp);

    always_comb begin
      logic signed [31:0] value;
      logic signed [31:0] scaled;
      logic signed [SMP_W-1:0] result[2];
      for (int i = 0; i < EP; i++) begin
        for (int c = 0; c < 2; c++) begin
          value = 32'($signed(time_rev[bitrev(OVERLAP+i, LOG2_N)][c]));
          if (out_shift > 0) begin
            scaled = (value + (32'sd1 <<< (out_shift - 1))) >>> out_shift;
          end else begin
            scaled = value <<< (-out_shift);
          end
          if (scaled > 32'sd511) result[c] = 10'sd511;
          else if (scaled < -32'sd512) result[c] = -10'sd512;
          else result[c] = scaled[SMP_W-1:0];
        end
        out_d[i].re = result[1];
        out_d[i].im = result[0];
      end
    end

    always_ff @(posedge clk_i) begin
      out_q <= out_d;
    end

    assign block_out[pol] = out_q;
  end

  // ASSERTIONS
  `SVL_ASSERT_INIT(a_build, P == 32 || P == 96)
  `SVL_ASSERT_INIT(a_latency, 1 + LAT_FFT + LAT_CMUL + LAT_IFFT + 1 == LAT_CD)
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_out_known, side_o.valid ? {x_o, y_o} : '0, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_bank_known, bank_use_o, clk_i, rst_ni)

endmodule
