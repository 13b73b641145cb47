// Viterbi-and-Viterbi phase estimate of one polarization with lookahead and unwrap.
module svl_cpr_vv
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter int P = 32
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cpr_tag_t [TAGS-1:0]              tag_i,   // tag of each pipeline register
    input  sym_t     [   P-1:0]              x_i,     // input symbols, register ST_IN
    output logic     [   P-1:0][PHASE_W-1:0] vv_o     // register ST_VV
);

  `include "svl_assert.svh"

  localparam int HALF = VV_HALF_MAX;
  localparam int EXT = P + 2 * HALF;  // previous tail, block, next head
  localparam int PROD_W = 2 * SYM_W + 1;
  localparam int QPROD_W = 2 * VV_W + 1;
  localparam int WIN_W = VV_W + $clog2(EXT) + 1;
  localparam int VEC_W = 20;  // window sum, |sum| < 33 * 2**13

  typedef struct packed {
    logic signed [VV_W-1:0] re;
    logic signed [VV_W-1:0] im;
  } quad_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
  } prod_t;

  typedef struct packed {
    logic signed [QPROD_W-1:0] rr;
    logic signed [QPROD_W-1:0] ii;
    logic signed [QPROD_W-1:0] ri;
  } qprod_t;

  // SQUARE
  prod_t [P-1:0] square_prod_q;
  quad_t [P-1:0] square_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      square_prod_q[k].rr <= PROD_W'(x_i[k].re * x_i[k].re);
      square_prod_q[k].ii <= PROD_W'(x_i[k].im * x_i[k].im);
      square_prod_q[k].ri <= PROD_W'(x_i[k].re * x_i[k].im);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      square_q[k].re <= VV_W'(round_sat(
          64'(square_prod_q[k].rr - square_prod_q[k].ii), VV_SHIFT, VV_W
      ));
      square_q[k].im <= VV_W'(round_sat(64'(square_prod_q[k].ri) <<< 1, VV_SHIFT, VV_W));
    end
  end

  // FOURTH POWER
  qprod_t [P-1:0] fourth_prod_q;
  quad_t  [P-1:0] fourth_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      fourth_prod_q[k].rr <= QPROD_W'(square_q[k].re * square_q[k].re);
      fourth_prod_q[k].ii <= QPROD_W'(square_q[k].im * square_q[k].im);
      fourth_prod_q[k].ri <= QPROD_W'(square_q[k].re * square_q[k].im);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      fourth_q[k].re <= VV_W'(round_sat(
          64'(fourth_prod_q[k].rr - fourth_prod_q[k].ii), VV_SHIFT, VV_W
      ));
      fourth_q[k].im <= VV_W'(round_sat(64'(fourth_prod_q[k].ri) <<< 1, VV_SHIFT, VV_W));
    end
  end

  // LOOKAHEAD WAIT
  // The block is held one extra cycle so that the next valid block is in
  // one of the two younger registers whatever the idle pattern.
  quad_t [P-1:0] wait_q;
  quad_t [P-1:0] current_q;
  quad_t [HALF-1:0] history_q;

  always_ff @(posedge clk_i) begin
    wait_q <= fourth_q;
    current_q <= wait_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (tag_i[ST_VV_CUR].side.valid) begin
      history_q <= current_q[P-1:P-HALF];
    end
  end

  // WINDOW PREFIX
  logic [EXT-1:0][WIN_W-1:0] ext_re;
  logic [EXT-1:0][WIN_W-1:0] ext_im;
  logic [EXT-1:0][WIN_W-1:0] sum_re;
  logic [EXT-1:0][WIN_W-1:0] sum_im;

  always_comb begin
    quad_t [HALF-1:0] previous;
    quad_t [P-1:0] next;
    previous = tag_i[ST_VV_CUR].first ? '0 : history_q;
    next = tag_i[ST_VV_CUR-1].side.valid ? wait_q : fourth_q;
    for (int j = 0; j < HALF; j++) begin
      ext_re[j] = WIN_W'(previous[j].re);
      ext_im[j] = WIN_W'(previous[j].im);
      ext_re[HALF+P+j] = WIN_W'(next[j].re);
      ext_im[HALF+P+j] = WIN_W'(next[j].im);
    end
    for (int k = 0; k < P; k++) begin
      ext_re[HALF+k] = WIN_W'(current_q[k].re);
      ext_im[HALF+k] = WIN_W'(current_q[k].im);
    end
  end

  svl_cpr_prefix #(
      .N     (EXT),
      .WIDTH (WIN_W),
      .STAGES(ST_VV_WIN - ST_VV_CUR - 1)
  ) u_prefix_re (
      .clk_i  (clk_i),
      .value_i(ext_re),
      .sum_o  (sum_re)
  );

  svl_cpr_prefix #(
      .N     (EXT),
      .WIDTH (WIN_W),
      .STAGES(ST_VV_WIN - ST_VV_CUR - 1)
  ) u_prefix_im (
      .clk_i  (clk_i),
      .value_i(ext_im),
      .sum_o  (sum_im)
  );

  // WINDOW SUM
  logic [P-1:0][VEC_W-1:0] window_re_q;
  logic [P-1:0][VEC_W-1:0] window_im_q;

  // The half window selects among constant taps only, so no index can leave
  // the prefix array whatever the field holds.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      logic [WIN_W-1:0] upper_re;
      logic [WIN_W-1:0] upper_im;
      logic [WIN_W-1:0] lower_re;
      logic [WIN_W-1:0] lower_im;
      upper_re = sum_re[HALF+k];
      upper_im = sum_im[HALF+k];
      lower_re = sum_re[HALF+k-1];
      lower_im = sum_im[HALF+k-1];
      for (int half = 1; half <= HALF; half++) begin
        if (int'(tag_i[ST_VV_WIN-1].vv_n) == half) begin
          upper_re = sum_re[HALF+k+half];
          upper_im = sum_im[HALF+k+half];
          if (HALF + k - half > 0) begin
            lower_re = sum_re[(HALF+k-half-1>0)?HALF+k-half-1 : 0];
            lower_im = sum_im[(HALF+k-half-1>0)?HALF+k-half-1 : 0];
          end else begin
            lower_re = '0;
            lower_im = '0;
          end
        end
      end
      window_re_q[k] <= VEC_W'(upper_re - lower_re);
      window_im_q[k] <= VEC_W'(upper_im - lower_im);
    end
  end

  // ANGLE
  logic [P-1:0][PHASE_W-1:0] angle;

  svl_cpr_vector #(
      .LANES(P),
      .IN_W (VEC_W)
  ) u_vector (
      .clk_i  (clk_i),
      .re_i   (window_re_q),
      .im_i   (window_im_q),
      .angle_o(angle)
  );

  // QUARTER ANGLE AND LANE DIFFERENCES
  logic [P-1:0][PHASE_W-1:0] diff_q;
  logic [QW-1:0] raw_q;

  always_ff @(posedge clk_i) begin
    logic [P-1:0][QW-1:0] raw;
    logic [P-1:0][QW-1:0] raw_before;
    for (int k = 0; k < P; k++) begin
      raw[k] = QW'((angle[k] - PHASE_W'(1 << (PHASE_W - 1))) >> (PHASE_W - QW));
    end
    raw_before[0] = tag_i[ST_VV_ANG].first ? '0 : raw_q;
    for (int k = 1; k < P; k++) begin
      raw_before[k] = raw[k-1];
    end
    for (int k = 0; k < P; k++) begin
      logic [QW-1:0] step;
      step = raw[k] - raw_before[k];
      diff_q[k] <= PHASE_W'($signed(step));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= '0;
    end else if (tag_i[ST_VV_ANG].side.valid) begin
      raw_q <= tag_i[ST_VV_ANG].vv_en ?
          QW'((angle[P-1] - PHASE_W'(1 << (PHASE_W - 1))) >> (PHASE_W - QW)) : '0;
    end
  end

  // UNWRAP
  logic [P-1:0][PHASE_W-1:0] unwrap_sum;
  logic [PHASE_W-1:0] carry_q;

  svl_cpr_prefix #(
      .N     (P),
      .WIDTH (PHASE_W),
      .STAGES(ST_VV - ST_VV_ANG - 2)
  ) u_prefix_unwrap (
      .clk_i  (clk_i),
      .value_i(diff_q),
      .sum_o  (unwrap_sum)
  );

  logic [PHASE_W-1:0] carry_in;
  assign carry_in = tag_i[ST_VV-1].first ? '0 : carry_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      vv_o[k] <= tag_i[ST_VV-1].vv_en ? carry_in + unwrap_sum[k] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else if (tag_i[ST_VV-1].side.valid) begin
      carry_q <= tag_i[ST_VV-1].vv_en ? carry_in + unwrap_sum[P-1] : '0;
    end
  end

  `SVL_ASSERT_INIT(a_window_fits, P >= 2 * VV_HALF_MAX)

endmodule
