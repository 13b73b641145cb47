// Gardner timing error of one EB block, summed over P symbols and both polarizations.
module svl_tloop_ted
  import svl_pkg::*;
#(
    parameter  int P      = 32,
    localparam int EP     = 2 * P,
    localparam int E_W    = 2 * SMP_W + 2,          // one symbol, one polarization
    localparam int SUM_W  = E_W + $clog2(EP),
    localparam int GAIN_W = 5,
    localparam int LOCK_W = 2 * SMP_W + $clog2(EP)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  smp_t        [    EP-1:0] x_i,
    input  smp_t        [    EP-1:0] y_i,
    input  logic                     valid_i,
    input  logic                     use_i,
    input  logic        [GAIN_W-1:0] kp_shift_i,
    input  logic        [GAIN_W-1:0] ki_shift_i,
    input  logic                     det_i,           // determinant form
    output logic signed [ SUM_W-1:0] sum_o,
    output logic                     use_o,
    output logic        [GAIN_W-1:0] kp_shift_o,
    output logic        [GAIN_W-1:0] ki_shift_o,
    output logic signed [ SUM_W-1:0] det_sum_o,
    output logic                     det_use_o,
    output logic        [GAIN_W-1:0] det_kp_shift_o,
    output logic        [GAIN_W-1:0] det_ki_shift_o,
    output logic        [LOCK_W-1:0] det_mid_o,       // lock terms, two cycles after det_sum_o
    output logic        [LOCK_W-1:0] det_cen_o
);

  `include "svl_assert.svh"

  localparam int TREE_STAGES = ($clog2(EP) + 1) / 2;
  localparam int TAG_DELAY = 3 + TREE_STAGES;
  localparam int D_W = SMP_W + 1;

  // HISTORY AND INPUT REGISTER
  // ext[i] holds sample i-2 of the block, so ext[0..1] are the last two samples
  // of the previous valid block.
  smp_t [1:0] x_hist_q, y_hist_q;
  smp_t [EP+1:0] x_ext_q, y_ext_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_hist_q <= '0;
      y_hist_q <= '0;
    end else if (valid_i) begin
      x_hist_q <= x_i[EP-1:EP-2];
      y_hist_q <= y_i[EP-1:EP-2];
    end
  end

  always_ff @(posedge clk_i) begin
    x_ext_q <= {x_i, x_hist_q};
    y_ext_q <= {y_i, y_hist_q};
  end

  // CENTRE DIFFERENCES
  typedef struct packed {
    logic signed [D_W-1:0] re;
    logic signed [D_W-1:0] im;
  } diff_t;

  diff_t [P-1:0] x_diff_q, y_diff_q;
  smp_t [P-1:0] x_mid_q, y_mid_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      x_diff_q[j].re <= D_W'(x_ext_q[2*j].re) - D_W'(x_ext_q[2*j+2].re);
      x_diff_q[j].im <= D_W'(x_ext_q[2*j].im) - D_W'(x_ext_q[2*j+2].im);
      y_diff_q[j].re <= D_W'(y_ext_q[2*j].re) - D_W'(y_ext_q[2*j+2].re);
      y_diff_q[j].im <= D_W'(y_ext_q[2*j].im) - D_W'(y_ext_q[2*j+2].im);
      x_mid_q[j] <= x_ext_q[2*j+1];
      y_mid_q[j] <= y_ext_q[2*j+1];
    end
  end

  // PRODUCTS
  logic signed [EP-1:0][E_W-1:0] error_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      error_q[j]   <= E_W'(x_mid_q[j].re * x_diff_q[j].re) + E_W'(x_mid_q[j].im * x_diff_q[j].im);
      error_q[P+j] <= E_W'(y_mid_q[j].re * y_diff_q[j].re) + E_W'(y_mid_q[j].im * y_diff_q[j].im);
    end
  end

  // BLOCK SUM
  svl_sum_tree #(
      .N     (EP),
      .IN_W  (E_W),
      .OUT_W (SUM_W),
      .STAGES(TREE_STAGES)
  ) u_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (error_q),
      .sum_o(sum_o)
  );

  // TAGS
  // A restart drops every block in flight.
  logic [TAG_DELAY-1:0] use_q;
  logic [TAG_DELAY-1:0][2*GAIN_W-1:0] gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else if (clear_i) begin
      use_q <= '0;
    end else begin
      use_q <= {use_q[TAG_DELAY-2:0], use_i && valid_i && !det_i};
    end
  end

  always_ff @(posedge clk_i) begin
    gain_q <= {gain_q[TAG_DELAY-2:0], {kp_shift_i, ki_shift_i}};
  end

  assign use_o = use_q[TAG_DELAY-1];
  assign {kp_shift_o, ki_shift_o} = gain_q[TAG_DELAY-1];

  // DETERMINANT FORM
  // The entry sums leave their trees with sum_o. Q and the off-diagonal of G
  // are formed from 8-bit copies, the diagonal of G from the Gardner terms.
  localparam int U_W = SMP_W - 2;
  localparam int SQ_W = 2 * U_W + 2;  // one sample, one entry
  localparam int LEAF_W = SQ_W + 1;  // centre minus midpoint
  localparam int H_W = 2 * U_W + 3;  // two products of a sample and a difference
  localparam int G_SUM_W = E_W + $clog2(P);
  localparam int Q_SUM_W = LEAF_W + $clog2(P);
  localparam int H_SUM_W = H_W + $clog2(EP);
  localparam int ENTRY_W = 16;
  localparam int DET_W = 34;
  localparam int ENTRY_SHIFT = (P == 32) ? 6 : 7;
  localparam int DET_SHIFT = 6;
  localparam int LOCK_SHIFT = 9;
  localparam int DET_STAGES = 1 + 3;  // entry scaling, then the determinant
  localparam int DET_TAG_DELAY = TAG_DELAY + DET_STAGES;

  typedef struct packed {
    logic signed [U_W-1:0] re;
    logic signed [U_W-1:0] im;
  } u_t;

  typedef struct packed {
    logic signed [U_W:0] re;
    logic signed [U_W:0] im;
  } du_t;

  function automatic u_t to_u(input smp_t v);
    return '{re: U_W'(v.re >>> 2), im: U_W'(v.im >>> 2)};
  endfunction

  // Sample terms and differences
  logic signed [EP-1:0][SQ_W-1:0] qxx_term_q, qyy_term_q, qr_term_q, qi_term_q;
  du_t [P-1:0] x_du_q, y_du_q;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < EP; n++) begin
      u_t ux, uy;
      ux = to_u(x_ext_q[n+2]);
      uy = to_u(y_ext_q[n+2]);
      qxx_term_q[n] <= SQ_W'(ux.re * ux.re) + SQ_W'(ux.im * ux.im);
      qyy_term_q[n] <= SQ_W'(uy.re * uy.re) + SQ_W'(uy.im * uy.im);
      qr_term_q[n]  <= SQ_W'(ux.re * uy.re) + SQ_W'(ux.im * uy.im);
      qi_term_q[n]  <= SQ_W'(ux.im * uy.re) - SQ_W'(ux.re * uy.im);
    end
    for (int j = 0; j < P; j++) begin
      u_t xa, xb, ya, yb;
      xa = to_u(x_ext_q[2*j]);
      xb = to_u(x_ext_q[2*j+2]);
      ya = to_u(y_ext_q[2*j]);
      yb = to_u(y_ext_q[2*j+2]);
      x_du_q[j].re <= (U_W + 1)'(xa.re) - (U_W + 1)'(xb.re);
      x_du_q[j].im <= (U_W + 1)'(xa.im) - (U_W + 1)'(xb.im);
      y_du_q[j].re <= (U_W + 1)'(ya.re) - (U_W + 1)'(yb.re);
      y_du_q[j].im <= (U_W + 1)'(ya.im) - (U_W + 1)'(yb.im);
    end
  end

  // Tree leaves
  logic signed [P-1:0][LEAF_W-1:0] qxx_leaf_q, qyy_leaf_q, qr_leaf_q, qi_leaf_q;
  logic signed [EP-1:0][H_W-1:0] hr_leaf_q, hi_leaf_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      u_t mx, my;
      mx = to_u(x_mid_q[j]);
      my = to_u(y_mid_q[j]);
      qxx_leaf_q[j] <= LEAF_W'($signed(qxx_term_q[2*j])) - LEAF_W'($signed(qxx_term_q[2*j+1]));
      qyy_leaf_q[j] <= LEAF_W'($signed(qyy_term_q[2*j])) - LEAF_W'($signed(qyy_term_q[2*j+1]));
      qr_leaf_q[j] <= LEAF_W'($signed(qr_term_q[2*j])) - LEAF_W'($signed(qr_term_q[2*j+1]));
      qi_leaf_q[j] <= LEAF_W'($signed(qi_term_q[2*j])) - LEAF_W'($signed(qi_term_q[2*j+1]));
      hr_leaf_q[2*j] <= H_W'(mx.re * y_du_q[j].re) + H_W'(mx.im * y_du_q[j].im);
      hr_leaf_q[2*j+1] <= H_W'(my.re * x_du_q[j].re) + H_W'(my.im * x_du_q[j].im);
      hi_leaf_q[2*j] <= H_W'(mx.im * y_du_q[j].re) - H_W'(mx.re * y_du_q[j].im);
      hi_leaf_q[2*j+1] <= H_W'(my.re * x_du_q[j].im) - H_W'(my.im * x_du_q[j].re);
    end
  end

  // Entry sums
  logic signed [G_SUM_W-1:0] gxx_sum, gyy_sum;
  logic signed [Q_SUM_W-1:0] qxx_sum, qyy_sum, qr_sum, qi_sum;
  logic signed [H_SUM_W-1:0] hr_sum, hi_sum;

  svl_sum_tree #(
      .N     (P),
      .IN_W  (E_W),
      .OUT_W (G_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_gxx_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (error_q[P-1:0]),
      .sum_o(gxx_sum)
  );

  svl_sum_tree #(
      .N     (P),
      .IN_W  (E_W),
      .OUT_W (G_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_gyy_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (error_q[EP-1:P]),
      .sum_o(gyy_sum)
  );

  svl_sum_tree #(
      .N     (P),
      .IN_W  (LEAF_W),
      .OUT_W (Q_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_qxx_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (qxx_leaf_q),
      .sum_o(qxx_sum)
  );

  svl_sum_tree #(
      .N     (P),
      .IN_W  (LEAF_W),
      .OUT_W (Q_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_qyy_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (qyy_leaf_q),
      .sum_o(qyy_sum)
  );

  svl_sum_tree #(
      .N     (P),
      .IN_W  (LEAF_W),
      .OUT_W (Q_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_qr_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (qr_leaf_q),
      .sum_o(qr_sum)
  );

  svl_sum_tree #(
      .N     (P),
      .IN_W  (LEAF_W),
      .OUT_W (Q_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_qi_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (qi_leaf_q),
      .sum_o(qi_sum)
  );

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (H_W),
      .OUT_W (H_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_hr_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (hr_leaf_q),
      .sum_o(hr_sum)
  );

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (H_W),
      .OUT_W (H_SUM_W),
      .STAGES(TREE_STAGES)
  ) u_hi_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (hi_leaf_q),
      .sum_o(hi_sum)
  );

  // Entries on one 16-bit scale
  function automatic logic signed [ENTRY_W-1:0] sat_entry(input logic signed [G_SUM_W-1:0] v);
    if (v > G_SUM_W'(32767)) return 16'sd32767;
    if (v < -G_SUM_W'(32768)) return -16'sd32768;
    return ENTRY_W'(v);
  endfunction

  logic signed [ENTRY_W-1:0] qxx_q, qyy_q, qr_q, qi_q, gxx_q, gyy_q, gr_q, gi_q;

  always_ff @(posedge clk_i) begin
    gxx_q <= sat_entry(G_SUM_W'(gxx_sum >>> ENTRY_SHIFT));
    gyy_q <= sat_entry(G_SUM_W'(gyy_sum >>> ENTRY_SHIFT));
    qxx_q <= sat_entry(G_SUM_W'(qxx_sum >>> (ENTRY_SHIFT - 4)));
    qyy_q <= sat_entry(G_SUM_W'(qyy_sum >>> (ENTRY_SHIFT - 4)));
    qr_q  <= sat_entry(G_SUM_W'(qr_sum >>> (ENTRY_SHIFT - 4)));
    qi_q  <= sat_entry(G_SUM_W'(qi_sum >>> (ENTRY_SHIFT - 4)));
    gr_q  <= sat_entry(G_SUM_W'(hr_sum >>> (ENTRY_SHIFT - 3)));
    gi_q  <= sat_entry(G_SUM_W'(hi_sum >>> (ENTRY_SHIFT - 3)));
  end

  // Determinant
  logic signed [DET_W-1:0] det_re, det_im;

  svl_tloop_det u_det (
      .clk_i(clk_i),
      .qxx_i(qxx_q),
      .qyy_i(qyy_q),
      .qr_i (qr_q),
      .qi_i (qi_q),
      .gxx_i(gxx_q),
      .gyy_i(gyy_q),
      .gr_i (gr_q),
      .gi_i (gi_q),
      .re_o (det_re),
      .im_o (det_im)
  );

  assign det_sum_o = SUM_W'(det_im >>> DET_SHIFT);

  // Lock terms
  logic [LOCK_W-1:0] im_mag_q, re_mag_q;
  logic re_neg_q;

  always_ff @(posedge clk_i) begin
    im_mag_q  <= LOCK_W'((det_im < 0 ? -det_im : det_im) >> LOCK_SHIFT);
    re_mag_q  <= LOCK_W'((det_re < 0 ? -det_re : det_re) >> LOCK_SHIFT);
    re_neg_q  <= det_re < 0;
    det_mid_o <= im_mag_q + (re_neg_q ? re_mag_q << 1 : '0);
    det_cen_o <= im_mag_q + (re_neg_q ? '0 : re_mag_q << 1);
  end

  // Determinant-form tags
  logic [DET_TAG_DELAY-1:0] det_use_q;
  logic [DET_STAGES-1:0][2*GAIN_W-1:0] det_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_use_q <= '0;
    end else if (clear_i) begin
      det_use_q <= '0;
    end else begin
      det_use_q <= {det_use_q[DET_TAG_DELAY-2:0], use_i && valid_i && det_i};
    end
  end

  always_ff @(posedge clk_i) begin
    det_gain_q <= {det_gain_q[DET_STAGES-2:0], gain_q[TAG_DELAY-1]};
  end

  assign det_use_o = det_use_q[DET_TAG_DELAY-1];
  assign {det_kp_shift_o, det_ki_shift_o} = det_gain_q[DET_STAGES-1];

  `SVL_ASSERT_INIT(a_tree, TREE_STAGES == (P == 32 ? 3 : 4))
  `SVL_ASSERT_INIT(a_entry_fit, G_SUM_W >= Q_SUM_W && G_SUM_W >= H_SUM_W)
  `SVL_ASSERT(a_sum_known, !use_o || !$isunknown(sum_o), clk_i, rst_ni)
  `SVL_ASSERT(a_det_known, !det_use_o || !$isunknown(det_sum_o), clk_i, rst_ni)
  `SVL_ASSERT(a_one_form, !(use_o && det_use_o), clk_i, rst_ni)

endmodule
