// Spectral-line rate and phase estimate on the CD output for the timing preload.
module svl_tloop_est
  import svl_pkg::*;
#(
    parameter  int P      = 32,
    localparam int EP     = 2 * P,
    localparam int ANG_W  = 20,
    localparam int STEP_W = 17
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              count_i,
    input  logic [       3:0] acq_log2_i,
    input  smp_t [    EP-1:0] x_i,
    input  smp_t [    EP-1:0] y_i,
    input  logic              valid_i,
    input  logic              det_i,       // determinant form, held through an acquisition
    output logic              last_o,
    output logic              done_o,
    output logic [STEP_W-1:0] delta_o,
    output logic [ ANG_W-1:0] centre_o
);

  `include "svl_assert.svh"

  localparam int U_W = SMP_W - 2;  // 8-bit copy of each component
  localparam int PQ_W = 2 * U_W + 2;
  localparam int TREE_STAGES = ($clog2(EP) + 1) / 2;
  localparam int Z_FULL_W = PQ_W + $clog2(EP);
  localparam int Z_SHIFT = $clog2(EP) - 4;
  localparam int Z_W = 18;
  localparam int ZP_W = 2 * Z_W;
  localparam int ACC_W = 40;
  // The sum of 2^15 rotations of at most 2^19 fits 36 bits, so the adder is
  // kept that wide and its value sign-extended, which shortens its carry chain.
  localparam int ACC_REG_W = 36;
  localparam int R_SHIFT = 16;
  localparam int CORDIC_W = 24;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_STAGES = 1 + CORDIC_ITER;  // fold, then one iteration per stage
  localparam int SOLVE_STAGES = 2 + CORDIC_STAGES + 2;
  localparam int DET_STAGES = 4;  // entry scaling and the determinant, in place of one stage
  localparam int D_EXT = TREE_STAGES + 28;
  localparam int EXT_MUL = 2 * D_EXT - 1;
  localparam int END_BLOCKS_DET = 3;  // blocks whose phasors give the phase
  localparam int EXT_MUL_DET = 2 * (D_EXT + DET_STAGES) - 1 + (END_BLOCKS_DET - 1);
  localparam int K_RATE = ((1 << 19) + P / 2) / P;
  localparam int LAG_DET = (P == 32) ? 16 : 4;  // blocks between the matrices of one product
  localparam int LAG_DET_LOG2 = $clog2(LAG_DET);
  localparam int K_RATE_DET = ((1 << 20) + LAG_DET * P / 2) / (LAG_DET * P);
  localparam int DISCARD = 16;
  localparam int N_W = 17;
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    TAG_NONE = 2'd0,
    TAG_HIST = 2'd1,
    TAG_SUM  = 2'd2,
    TAG_LAST = 2'd3
  } tag_e;

  // BLOCK NUMBERING
  logic [N_W-1:0] count_q;
  logic [N_W-1:0] last_index;
  tag_e tag_in;

  assign last_index = N_W'(DISCARD + 1) + (N_W'(1) << acq_log2_i);

  always_comb begin
    tag_in = TAG_NONE;
    if (count_i && valid_i) begin
      if (count_q == last_index) begin
        tag_in = TAG_LAST;
      end else if (count_q >= N_W'(DISCARD + (det_i ? LAG_DET : 2))) begin
        tag_in = TAG_SUM;
      end else if (count_q >= N_W'(DISCARD)) begin
        tag_in = TAG_HIST;
      end
    end
  end

  assign last_o = tag_in == TAG_LAST;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (count_i && valid_i && count_q != last_index) begin
      count_q <= count_q + 1'b1;
    end
  end

  // SQUARE-LAW AND QUADRATURE TERMS
  typedef struct packed {
    logic signed [U_W-1:0] re;
    logic signed [U_W-1:0] im;
  } u_t;

  // The 8-bit copies are registered first, because the CD output also fans
  // out to the interpolator and the product stage has no slack for the wires.
  u_t [EP-1:0] ux_q, uy_q;
  logic in_valid_q;
  u_t ux_last_q, uy_last_q;
  logic signed [EP-1:0][PQ_W-1:0] p_q, q_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EP; k++) begin
      ux_q[k] <= '{re: U_W'(x_i[k].re >>> 2), im: U_W'(x_i[k].im >>> 2)};
      uy_q[k] <= '{re: U_W'(y_i[k].re >>> 2), im: U_W'(y_i[k].im >>> 2)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      ux_last_q  <= '0;
      uy_last_q  <= '0;
    end else begin
      in_valid_q <= valid_i;
      if (in_valid_q) begin
        ux_last_q <= ux_q[EP-1];
        uy_last_q <= uy_q[EP-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EP; k++) begin
      u_t xp, yp;
      logic signed [PQ_W-1:0] p, q;
      xp = (k == 0) ? ux_last_q : ux_q[(k+EP-1)%EP];
      yp = (k == 0) ? uy_last_q : uy_q[(k+EP-1)%EP];
      p = PQ_W'(ux_q[k].re * ux_q[k].re) + PQ_W'(ux_q[k].im * ux_q[k].im)
        + PQ_W'(uy_q[k].re * uy_q[k].re) + PQ_W'(uy_q[k].im * uy_q[k].im);
      q = PQ_W'(ux_q[k].re * xp.re) + PQ_W'(ux_q[k].im * xp.im)
        + PQ_W'(uy_q[k].re * yp.re) + PQ_W'(uy_q[k].im * yp.im);
      // Odd terms enter inverted, and the P missing ones are added after the sum.
      p_q[k] <= (k % 2 == 0) ? p : ~p;
      q_q[k] <= (k % 2 == 0) ? q : ~q;
    end
  end

  // BLOCK SUMS
  logic signed [Z_FULL_W-1:0] zr_full, zi_full;

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (PQ_W),
      .OUT_W (Z_FULL_W),
      .STAGES(TREE_STAGES)
  ) u_sum_r (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (p_q),
      .sum_o(zr_full)
  );

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (PQ_W),
      .OUT_W (Z_FULL_W),
      .STAGES(TREE_STAGES)
  ) u_sum_i (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (q_q),
      .sum_o(zi_full)
  );

  // TONE MATRIX
  // Even and odd samples have trees of their own, subtracted when the
  // entries are scaled, which keeps an inversion out of the product stage.
  localparam int ENTRY_W = 16;
  localparam int DET_W = 34;
  localparam int ENTRY_SHIFT = (P == 32) ? 1 : 3;
  localparam int DET_Z_SHIFT = 13;
  localparam int ENTRY_SUM_W = Z_FULL_W + 1;

  localparam int ENTRIES = 8;
  localparam int HALF_SUM_W = PQ_W + $clog2(EP);

  // Leaves by entry, parity and sample pair; the off-diagonal of G has two per sample
  logic signed [ENTRIES-1:0][1:0][EP-1:0][PQ_W-1:0] leaf_q;

  // Two more copies of the 8-bit samples carry the matrix terms, so that no
  // sample register drives more products than in the trace form. The
  // attribute stops synthesis from merging them back.
  for (genvar c = 0; c < 2; c++) begin : g_copy
    (* keep *) u_t [EP-1:0] mx_q;
    (* keep *) u_t [EP-1:0] my_q;
    (* keep *) u_t mx_last_q;
    (* keep *) u_t my_last_q;

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < EP; k++) begin
        mx_q[k] <= '{re: U_W'(x_i[k].re >>> 2), im: U_W'(x_i[k].im >>> 2)};
        my_q[k] <= '{re: U_W'(y_i[k].re >>> 2), im: U_W'(y_i[k].im >>> 2)};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mx_last_q <= '0;
        my_last_q <= '0;
      end else if (in_valid_q) begin
        mx_last_q <= mx_q[EP-1];
        my_last_q <= my_q[EP-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EP; k++) begin
      u_t ux, uy, xp, yp, vx, vy, vxp, vyp;
      logic signed [9:0][PQ_W-1:0] term;
      ux = g_copy[0].mx_q[k];
      uy = g_copy[0].my_q[k];
      xp = (k == 0) ? g_copy[0].mx_last_q : g_copy[0].mx_q[(k+EP-1)%EP];
      yp = (k == 0) ? g_copy[0].my_last_q : g_copy[0].my_q[(k+EP-1)%EP];
      vx = g_copy[1].mx_q[k];
      vy = g_copy[1].my_q[k];
      vxp = (k == 0) ? g_copy[1].mx_last_q : g_copy[1].mx_q[(k+EP-1)%EP];
      vyp = (k == 0) ? g_copy[1].my_last_q : g_copy[1].my_q[(k+EP-1)%EP];
      term[0] = PQ_W'(ux.re * ux.re) + PQ_W'(ux.im * ux.im);
      term[1] = PQ_W'(uy.re * uy.re) + PQ_W'(uy.im * uy.im);
      term[2] = PQ_W'(ux.re * uy.re) + PQ_W'(ux.im * uy.im);
      term[3] = PQ_W'(ux.im * uy.re) - PQ_W'(ux.re * uy.im);
      term[4] = PQ_W'(ux.re * xp.re) + PQ_W'(ux.im * xp.im);
      term[5] = PQ_W'(uy.re * yp.re) + PQ_W'(uy.im * yp.im);
      term[6] = PQ_W'(vx.re * vyp.re) + PQ_W'(vx.im * vyp.im);
      term[7] = PQ_W'(vy.re * vxp.re) + PQ_W'(vy.im * vxp.im);
      term[8] = PQ_W'(vx.im * vyp.re) - PQ_W'(vx.re * vyp.im);
      term[9] = PQ_W'(vy.re * vxp.im) - PQ_W'(vy.im * vxp.re);
      for (int e = 0; e < 6; e++) begin
        leaf_q[e][k%2][k/2]   <= term[e];
        leaf_q[e][k%2][P+k/2] <= '0;
      end
      leaf_q[6][k%2][k/2]   <= term[6];
      leaf_q[6][k%2][P+k/2] <= term[7];
      leaf_q[7][k%2][k/2]   <= term[8];
      leaf_q[7][k%2][P+k/2] <= term[9];
    end
  end

  logic signed [ENTRIES-1:0][1:0][HALF_SUM_W-1:0] half_sum;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      svl_sum_tree #(
          .N     (EP),
          .IN_W  (PQ_W),
          .OUT_W (HALF_SUM_W),
          .STAGES(TREE_STAGES)
      ) u_sum (
          .clk_i(clk_i),
          .en_i (1'b1),
          .d_i  (leaf_q[e][parity]),
          .sum_o(half_sum[e][parity])
      );
    end
  end

  function automatic logic signed [ENTRY_W-1:0] sat_entry(input logic signed [ENTRY_SUM_W-1:0] v);
    if (v > ENTRY_SUM_W'(32767)) return 16'sd32767;
    if (v < -ENTRY_SUM_W'(32768)) return -16'sd32768;
    return ENTRY_W'(v);
  endfunction

  function automatic logic signed [ENTRY_SUM_W-1:0] entry(
      input logic signed [1:0][HALF_SUM_W-1:0] sums);
    return ENTRY_SUM_W'($signed(sums[0])) - ENTRY_SUM_W'($signed(sums[1]));
  endfunction

  logic signed [ENTRY_W-1:0] qxx_q, qyy_q, qr_q, qi_q, gxx_q, gyy_q, gr_q, gi_q;

  always_ff @(posedge clk_i) begin
    qxx_q <= sat_entry(entry(half_sum[0]) >>> ENTRY_SHIFT);
    qyy_q <= sat_entry(entry(half_sum[1]) >>> ENTRY_SHIFT);
    qr_q  <= sat_entry(entry(half_sum[2]) >>> ENTRY_SHIFT);
    qi_q  <= sat_entry(entry(half_sum[3]) >>> ENTRY_SHIFT);
    gxx_q <= sat_entry(entry(half_sum[4]) >>> ENTRY_SHIFT);
    gyy_q <= sat_entry(entry(half_sum[5]) >>> ENTRY_SHIFT);
    gr_q  <= sat_entry(entry(half_sum[6]) >>> (ENTRY_SHIFT + 1));
    gi_q  <= sat_entry(entry(half_sum[7]) >>> (ENTRY_SHIFT + 1));
  end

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

  // TAGS TO THE ACCUMULATOR
  localparam int TAG_DELAY = 2 + TREE_STAGES + 2 + DET_STAGES;
  tag_e [TAG_DELAY-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= {TAG_DELAY{TAG_NONE}};
    end else if (clear_i) begin
      tag_q <= {TAG_DELAY{TAG_NONE}};
    end else begin
      tag_q <= {tag_q[TAG_DELAY-2:0], tag_in};
    end
  end

  // SCALED PHASOR AND LAG HISTORY
  function automatic logic signed [Z_W-1:0] scale_z(input logic signed [Z_FULL_W-1:0] z);
    logic signed [Z_FULL_W-1:0] shifted;
    shifted = z >>> Z_SHIFT;
    if (shifted > Z_FULL_W'(Z_MAX)) begin
      return Z_MAX;
    end else if (shifted < Z_FULL_W'(Z_MIN)) begin
      return Z_MIN;
    end
    return Z_W'(shifted);
  endfunction

  logic signed [Z_W-1:0] zr_q, zi_q, zr1_q, zi1_q, zr2_q, zi2_q;
  logic signed [Z_W+1:0] zr_end_q, zi_end_q;
  tag_e tag_z;
  tag_e tag_prod;

  assign tag_z = det_i ? tag_q[TREE_STAGES+2+DET_STAGES] : tag_q[TREE_STAGES+2];
  assign tag_prod = det_i ? tag_q[TREE_STAGES+3+DET_STAGES] : tag_q[TREE_STAGES+3];

  function automatic logic signed [Z_W-1:0] scale_det(input logic signed [DET_W-1:0] v);
    logic signed [DET_W-1:0] shifted;
    shifted = v >>> DET_Z_SHIFT;
    if (shifted > DET_W'(Z_MAX)) begin
      return Z_MAX;
    end else if (shifted < DET_W'(Z_MIN)) begin
      return Z_MIN;
    end
    return Z_W'(shifted);
  endfunction

  // The determinant leaves its pipeline DET_STAGES cycles after the trace
  // sums, and the tags of the form are read that much later.
  always_ff @(posedge clk_i) begin
    zr_q <= det_i ? scale_det(det_re) : scale_z(zr_full + Z_FULL_W'(P));
    zi_q <= det_i ? scale_det(det_im) : scale_z(zi_full + Z_FULL_W'(P));
    if (tag_z != TAG_NONE) begin
      zr1_q <= zr_q;
      zi1_q <= zi_q;
      zr2_q <= zr1_q;
      zi2_q <= zi1_q;
    end
    if (tag_z == TAG_LAST) begin
      // The determinant of one block is too noisy for the phase, so the last
      // three are summed and the extrapolation starts from the middle one.
      if (det_i) begin
        zr_end_q <= (Z_W + 2)'(zr_q) + (Z_W + 2)'(zr1_q) + (Z_W + 2)'(zr2_q);
        zi_end_q <= (Z_W + 2)'(zi_q) + (Z_W + 2)'(zi1_q) + (Z_W + 2)'(zi2_q);
      end else begin
        zr_end_q <= (Z_W + 2)'(zr_q);
        zi_end_q <= (Z_W + 2)'(zi_q);
      end
    end
  end

  // MATRIX ROTATION
  // The determinant is too noisy block by block for the rate, because the
  // off-diagonal self-noise enters it squared. The rate is taken instead from
  // the inner product of matrices LAG_DET blocks apart, which turns at the
  // timing rate whatever the DGD and has no noise-by-noise bias.
  localparam int C_W = ENTRY_W + 1;
  localparam int CP_W = 2 * C_W;

  typedef struct packed {
    logic signed [C_W-1:0] re;
    logic signed [C_W-1:0] im;
  } c_t;

  c_t [3:0] c_q;  // xx, yy, xy, yx
  c_t [LAG_DET-1:0][3:0] c_hist_q;
  logic signed [3:0][CP_W-1:0] c_rr_q, c_ii_q, c_ir_q, c_ri_q;
  logic signed [3:0][CP_W:0] pair_re_q, pair_im_q;
  logic signed [ZP_W-1:0] half_re_a_q, half_re_b_q, half_im_a_q, half_im_b_q;
  tag_e tag_c;

  assign tag_c = tag_q[TREE_STAGES+3];

  always_ff @(posedge clk_i) begin
    c_q[0] <= '{re: C_W'(qxx_q), im: C_W'(gxx_q)};
    c_q[1] <= '{re: C_W'(qyy_q), im: C_W'(gyy_q)};
    c_q[2] <= '{re: C_W'(qr_q) - C_W'(gi_q), im: C_W'(qi_q) + C_W'(gr_q)};
    c_q[3] <= '{re: C_W'(qr_q) + C_W'(gi_q), im: C_W'(gr_q) - C_W'(qi_q)};
    if (tag_c != TAG_NONE) begin
      c_hist_q <= {c_hist_q[LAG_DET-2:0], c_q};
    end
    for (int e = 0; e < 4; e++) begin
      c_rr_q[e] <= c_q[e].re * c_hist_q[LAG_DET-1][e].re;
      c_ii_q[e] <= c_q[e].im * c_hist_q[LAG_DET-1][e].im;
      c_ir_q[e] <= c_q[e].im * c_hist_q[LAG_DET-1][e].re;
      c_ri_q[e] <= c_q[e].re * c_hist_q[LAG_DET-1][e].im;
      pair_re_q[e] <= (CP_W + 1)'($signed(c_rr_q[e])) + (CP_W + 1)'($signed(c_ii_q[e]));
      pair_im_q[e] <= (CP_W + 1)'($signed(c_ir_q[e])) - (CP_W + 1)'($signed(c_ri_q[e]));
    end
    half_re_a_q <= ZP_W'($signed(pair_re_q[0])) + ZP_W'($signed(pair_re_q[1]));
    half_re_b_q <= ZP_W'($signed(pair_re_q[2])) + ZP_W'($signed(pair_re_q[3]));
    half_im_a_q <= ZP_W'($signed(pair_im_q[0])) + ZP_W'($signed(pair_im_q[1]));
    half_im_b_q <= ZP_W'($signed(pair_im_q[2])) + ZP_W'($signed(pair_im_q[3]));
  end

  // TWO-BLOCK ROTATION
  // In the determinant form the product registers carry the halves of the
  // matrix inner product, so the accumulator path is the same in both forms.
  logic signed [ZP_W-1:0] prod_rr_q, prod_ii_q, prod_ir_q, prod_ri_q;
  logic signed [ACC_REG_W-1:0] acc_re_q, acc_im_q;
  logic signed [ZP_W-R_SHIFT:0] rot_re, rot_im;

  always_ff @(posedge clk_i) begin
    if (det_i) begin
      prod_rr_q <= half_re_a_q;
      prod_ii_q <= half_re_b_q;
      prod_ir_q <= half_im_a_q;
      prod_ri_q <= -half_im_b_q;
    end else begin
      prod_rr_q <= zr_q * zr2_q;
      prod_ii_q <= zi_q * zi2_q;
      prod_ir_q <= zi_q * zr2_q;
      prod_ri_q <= zr_q * zi2_q;
    end
  end

  assign rot_re = (ZP_W - R_SHIFT + 1)'(((ZP_W + 1)'(prod_rr_q) + (ZP_W + 1)'(prod_ii_q)) >>> R_SHIFT);
  assign rot_im = (ZP_W - R_SHIFT + 1)'(((ZP_W + 1)'(prod_ir_q) - (ZP_W + 1)'(prod_ri_q)) >>> R_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (clear_i) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (tag_prod == TAG_SUM || tag_prod == TAG_LAST) begin
      acc_re_q <= acc_re_q + ACC_REG_W'(rot_re);
      acc_im_q <= acc_im_q + ACC_REG_W'(rot_im);
    end
  end

  // SOLVE PIPELINE VALID
  // The chain starts in the cycle after block E reaches the accumulator.
  logic [SOLVE_STAGES:0] solve_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_q <= '0;
    end else if (clear_i) begin
      solve_q <= '0;
    end else begin
      solve_q <= {solve_q[SOLVE_STAGES-1:0], tag_prod == TAG_LAST};
    end
  end

  assign done_o = solve_q[SOLVE_STAGES];

  // NORMALIZATION
  function automatic logic [5:0] redundant(input logic [ACC_W-1:0] v);
    logic [5:0] count;
    count = 6'(ACC_W - 1);
    for (int i = 0; i < ACC_W - 1; i++) begin
      if (v[i] != v[ACC_W-1]) begin
        count = 6'(ACC_W - 2 - i);
      end
    end
    return count;
  endfunction

  function automatic logic [5:0] min_shift(input logic [ACC_W-1:0] a, input logic [ACC_W-1:0] b);
    logic [5:0] sa, sb;
    sa = redundant(a);
    sb = redundant(b);
    return (sa < sb) ? sa : sb;
  endfunction

  logic [ACC_W-1:0] rate_re_q, rate_im_q, end_re_q, end_im_q;
  logic [5:0] rate_shift_q, end_shift_q;
  logic signed [CORDIC_W-1:0] rate_x_q, rate_y_q, end_x_q, end_y_q;

  always_ff @(posedge clk_i) begin
    rate_re_q    <= ACC_W'(acc_re_q);
    rate_im_q    <= ACC_W'(acc_im_q);
    end_re_q     <= ACC_W'(zr_end_q);
    end_im_q     <= ACC_W'(zi_end_q);
    rate_shift_q <= min_shift(ACC_W'(acc_re_q), ACC_W'(acc_im_q));
    end_shift_q  <= min_shift(ACC_W'(zr_end_q), ACC_W'(zi_end_q));
  end

  function automatic logic [CORDIC_W-1:0] top(input logic [ACC_W-1:0] v, input logic [5:0] shift);
    return CORDIC_W'((v << shift) >> (ACC_W - CORDIC_W));
  endfunction

  always_ff @(posedge clk_i) begin
    rate_x_q <= top(rate_re_q, rate_shift_q);
    rate_y_q <= top(rate_im_q, rate_shift_q);
    end_x_q  <= top(end_re_q, end_shift_q);
    end_y_q  <= top(end_im_q, end_shift_q);
  end

  // ANGLES
  logic [ANG_W-1:0] rate_cordic, end_cordic, rate_angle, end_angle;
  logic rate_zero, end_zero;
  logic signed [CORDIC_W+2:0] rate_x_unused, rate_y_unused, end_x_unused, end_y_unused;

  svl_cordic #(
      .ITER     (CORDIC_ITER),
      .PER_STAGE(1),
      .FOLD_REG (1'b1),
      .IN_W     (CORDIC_W),
      .WORK_W   (CORDIC_W + 3),
      .ANG_W    (ANG_W)
  ) u_cordic_rate (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (rate_x_q),
      .y_i  (rate_y_q),
      .z_i  ('0),
      .x_o  (rate_x_unused),
      .y_o  (rate_y_unused),
      .z_o  (rate_cordic)
  );

  svl_cordic #(
      .ITER     (CORDIC_ITER),
      .PER_STAGE(1),
      .FOLD_REG (1'b1),
      .IN_W     (CORDIC_W),
      .WORK_W   (CORDIC_W + 3),
      .ANG_W    (ANG_W)
  ) u_cordic_end (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (end_x_q),
      .y_i  (end_y_q),
      .z_i  ('0),
      .x_o  (end_x_unused),
      .y_o  (end_y_unused),
      .z_o  (end_cordic)
  );

  // The CORDIC turns a pair of zeros into the sum of its table, so a zero pair
  // is flagged beside it and given angle 0.
  svl_pipe #(
      .WIDTH(2),
      .DEPTH(CORDIC_STAGES)
  ) u_zero (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({rate_x_q == '0 && rate_y_q == '0, end_x_q == '0 && end_y_q == '0}),
      .q_o   ({rate_zero, end_zero})
  );

  assign rate_angle = rate_zero ? '0 : rate_cordic;
  assign end_angle  = end_zero ? '0 : end_cordic;

  // STEP AND CENTRE
  localparam int DMUL_W = ANG_W + 17;
  localparam int EXT_W = ANG_W + 7;
  localparam logic signed [DMUL_W-1:0] ROUND_HALF = DMUL_W'(1) << 15;
  localparam logic signed [DMUL_W-1:0] STEP_MAX = DMUL_W'(1) << 16;

  logic signed [DMUL_W-1:0] step_mul_q;
  logic signed [EXT_W-1:0] extend_q;
  logic [ANG_W-1:0] phase_end_q;
  logic signed [DMUL_W-1:0] step_round;
  logic [ANG_W-1:0] phase_load;

  always_ff @(posedge clk_i) begin
    step_mul_q  <= -(DMUL_W'($signed(rate_angle)) * DMUL_W'(det_i ? K_RATE_DET : K_RATE));
    extend_q    <= EXT_W'($signed(rate_angle)) * EXT_W'(det_i ? EXT_MUL_DET : EXT_MUL);
    phase_end_q <= end_angle;
  end

  assign step_round = (step_mul_q + ROUND_HALF) >>> 16;
  // The rotation spans LAG_DET blocks, and the determinant turns at twice the timing rate.
  assign phase_load = phase_end_q + ANG_W'(extend_q >>> (det_i ? LAG_DET_LOG2 : 2));

  always_ff @(posedge clk_i) begin
    if (step_round < 0) begin
      delta_o <= '0;
    end else if (step_round > STEP_MAX) begin
      delta_o <= STEP_W'(STEP_MAX);
    end else begin
      delta_o <= STEP_W'(step_round);
    end
    centre_o <= -phase_load;
  end

  `SVL_ASSERT_INIT(a_solve_depth, SOLVE_STAGES == 21)
  `SVL_ASSERT(
      a_acc_range,
      acc_re_q[ACC_REG_W-1:ACC_REG_W-2] != 2'b01 && acc_re_q[ACC_REG_W-1:ACC_REG_W-2] != 2'b10 && acc_im_q[ACC_REG_W-1:ACC_REG_W-2] != 2'b01 && acc_im_q[ACC_REG_W-1:ACC_REG_W-2] != 2'b10,
      clk_i, rst_ni)
  `SVL_ASSERT(a_done_known, !done_o || !$isunknown({delta_o, centre_o}), clk_i, rst_ni)

endmodule
