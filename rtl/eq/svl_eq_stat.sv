// Per-block X dispersion and X/Y decision correlation for the start-up sequence.
module svl_eq_stat
  import svl_pkg::*;
  import svl_eq_pkg::*;
#(
    parameter int P = 32
) (
    input  logic              clk_i,
    input  sym_t      [P-1:0] x_i,
    input  sym_t      [P-1:0] y_i,
    input  mod_e              mod_i,  // modulation of the block on x_i
    output blk_stat_t         stat_o  // STAT_AT cycles after x_i
);

  `include "svl_assert.svh"

  localparam int SQ_W = 2 * SYM_W - 1;  // square of a 12-bit component
  localparam int M_W = SQ_W + 1;
  localparam int DIFF_W = M_W + 1;
  localparam int V_W = 12;
  localparam int A_W = 16;
  localparam int SIGN_FIRST = CORR_FIRST - MAX_LAG;  // earliest symbol of any pair
  localparam int SIGNS = CORR_LANES + MAX_LAG;
  localparam int TREE_STAGES = 3;
  localparam int STAT_LAT = 8;  // without the wait for the accumulation
  localparam int WAIT = STAT_AT - STAT_LAT;

  // SQUARES AND SIGNS
  function automatic logic [SQ_W-1:0] square(logic signed [SYM_W-1:0] value);
    logic [SYM_W-1:0] size;
    size = value[SYM_W-1] ? SYM_W'(-value) : SYM_W'(value);
    return SQ_W'(size) * SQ_W'(size);
  endfunction

  logic [DISP_LANES-1:0][SQ_W-1:0] sq_re_q;
  logic [DISP_LANES-1:0][SQ_W-1:0] sq_im_q;
  logic [SIGNS-1:0] sign_xr_q;
  logic [SIGNS-1:0] sign_xi_q;
  logic [SIGNS-1:0] sign_yr_q;
  logic [SIGNS-1:0] sign_yi_q;
  mod_e mod1_q;
  mod_e mod2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < DISP_LANES; j++) begin
      sq_re_q[j] <= square(x_i[j].re);
      sq_im_q[j] <= square(x_i[j].im);
    end
    for (int j = 0; j < SIGNS; j++) begin
      sign_xr_q[j] <= x_i[SIGN_FIRST+j].re[SYM_W-1];
      sign_xi_q[j] <= x_i[SIGN_FIRST+j].im[SYM_W-1];
      sign_yr_q[j] <= y_i[SIGN_FIRST+j].re[SYM_W-1];
      sign_yi_q[j] <= y_i[SIGN_FIRST+j].im[SYM_W-1];
    end
    mod1_q <= mod_i;
    mod2_q <= mod1_q;
  end

  // The signs wait here rather than the finished statistics, because they are fewer bits
  // than the fifteen lags of sums.
  logic [SIGNS-1:0] neg_xr;
  logic [SIGNS-1:0] neg_xi;
  logic [SIGNS-1:0] neg_yr;
  logic [SIGNS-1:0] neg_yi;

  svl_pipe #(
      .WIDTH(4 * SIGNS),
      .DEPTH(WAIT + 3)
  ) u_sign_wait (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   ({sign_yi_q, sign_yr_q, sign_xi_q, sign_xr_q}),
      .q_o   ({neg_yi, neg_yr, neg_xi, neg_xr})
  );

  // DISTANCE TO THE RING
  logic [DISP_LANES-1:0][M_W-1:0] m_q;
  logic signed [DISP_LANES-1:0][DIFF_W-1:0] diff_q;
  logic [DISP_LANES-1:0][V_W-1:0] v_q;
  logic [DISP_LANES-1:0][A_W:0] a_q;
  logic [M_W-1:0] ring;

  assign ring = (mod2_q == MOD_16QAM) ? M_W'(RING_CMA16) : M_W'(RING_QPSK);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < DISP_LANES; j++) begin
      m_q[j]    <= M_W'(sq_re_q[j]) + M_W'(sq_im_q[j]);
      diff_q[j] <= $signed({1'b0, m_q[j]}) - $signed({1'b0, ring});
      v_q[j]    <= clip(diff_q[j]);
      a_q[j]    <= {1'b0, A_W'((2 * V_W)'(v_q[j]) * (2 * V_W)'(v_q[j]) >> 8)};
    end
  end

  // The eight low bits of the distance are truncated away.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [V_W-1:0] clip(logic signed [DIFF_W-1:0] diff);
    logic [DIFF_W-1:0] distance;
    distance = diff[DIFF_W-1] ? DIFF_W'(-diff) : DIFF_W'(diff);
    return (distance[DIFF_W-1:8] > (DIFF_W - 8)'((1 << V_W) - 1)) ? {V_W{1'b1}} : distance[V_W+7:8];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CORRELATION AGREEMENTS
  // A_d = 2 * (rr + ii) - 48 and B_d = 2 * (ir - ri), with each count the number of lanes in
  // which the two decision signs agree. The block gives A_d + B_d and A_d - B_d, the larger of
  // whose magnitudes is |A_d| + |B_d|. Both lie in -48..48 and are formed modulo 128.
  localparam int GROUP = 8;
  localparam int GROUPS = CORR_LANES / GROUP;
  localparam int PART_W = $clog2(GROUP + 1);
  localparam int COUNT_W = $clog2(CORR_LANES + 1);

  // Lag index d holds lag d - MAX_LAG. Lane l pairs the later symbol CORR_FIRST + l with the
  // symbol that lies the lag away on the other output.
  function automatic int x_lane(int d, int l);
    return CORR_FIRST - SIGN_FIRST + l - ((d > MAX_LAG) ? d - MAX_LAG : 0);
  endfunction

  function automatic int y_lane(int d, int l);
    return CORR_FIRST - SIGN_FIRST + l - ((d < MAX_LAG) ? MAX_LAG - d : 0);
  endfunction

  logic [LAGS-1:0][CORR_LANES-1:0] same_rr_q;
  logic [LAGS-1:0][CORR_LANES-1:0] same_ii_q;
  logic [LAGS-1:0][CORR_LANES-1:0] same_ir_q;  // X imaginary with Y real
  logic [LAGS-1:0][CORR_LANES-1:0] same_ri_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < LAGS; d++) begin
      for (int l = 0; l < CORR_LANES; l++) begin
        same_rr_q[d][l] <= neg_xr[x_lane(d, l)] == neg_yr[y_lane(d, l)];
        same_ii_q[d][l] <= neg_xi[x_lane(d, l)] == neg_yi[y_lane(d, l)];
        same_ir_q[d][l] <= neg_xi[x_lane(d, l)] == neg_yr[y_lane(d, l)];
        same_ri_q[d][l] <= neg_xr[x_lane(d, l)] == neg_yi[y_lane(d, l)];
      end
    end
  end

  function automatic logic [PART_W-1:0] count_group(logic [CORR_LANES-1:0] same, int group);
    logic [PART_W-1:0] count;
    count = '0;
    for (int l = 0; l < GROUP; l++) begin
      count = count + PART_W'(same[group*GROUP+l]);
    end
    return count;
  endfunction

  logic [LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_rr_q;
  logic [LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ii_q;
  logic [LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ir_q;
  logic [LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ri_q;
  logic [LAGS-1:0][COUNT_W:0] count_a_q;  // rr + ii
  logic [LAGS-1:0][COUNT_W-1:0] count_ir_q;
  logic [LAGS-1:0][COUNT_W-1:0] count_ri_q;
  logic [LAGS-1:0][CORR_W-1:0] corr_u_q;
  logic [LAGS-1:0][CORR_W-1:0] corr_v_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < LAGS; d++) begin
      for (int g = 0; g < GROUPS; g++) begin
        part_rr_q[d][g] <= count_group(same_rr_q[d], g);
        part_ii_q[d][g] <= count_group(same_ii_q[d], g);
        part_ir_q[d][g] <= count_group(same_ir_q[d], g);
        part_ri_q[d][g] <= count_group(same_ri_q[d], g);
      end
      count_a_q[d]  <= (COUNT_W + 1)'(part_rr_q[d][0]) + (COUNT_W + 1)'(part_rr_q[d][1]) +
          (COUNT_W + 1)'(part_rr_q[d][2]) + (COUNT_W + 1)'(part_ii_q[d][0]) +
          (COUNT_W + 1)'(part_ii_q[d][1]) + (COUNT_W + 1)'(part_ii_q[d][2]);
      count_ir_q[d] <= COUNT_W'(part_ir_q[d][0]) + COUNT_W'(part_ir_q[d][1]) +
          COUNT_W'(part_ir_q[d][2]);
      count_ri_q[d] <= COUNT_W'(part_ri_q[d][0]) + COUNT_W'(part_ri_q[d][1]) +
          COUNT_W'(part_ri_q[d][2]);
      corr_u_q[d] <= CORR_W'({count_a_q[d], 1'b0}) + CORR_W'({count_ir_q[d], 1'b0}) -
          CORR_W'({count_ri_q[d], 1'b0}) - CORR_W'(2 * CORR_LANES);
      corr_v_q[d] <= CORR_W'({count_a_q[d], 1'b0}) - CORR_W'({count_ir_q[d], 1'b0}) +
          CORR_W'({count_ri_q[d], 1'b0}) - CORR_W'(2 * CORR_LANES);
    end
  end

  // SUMS
  logic [DISP_W-1:0] disp_sum;
  logic [DISP_W-1:0] disp_late;

  svl_sum_tree #(
      .N     (DISP_LANES),
      .IN_W  (A_W + 1),
      .OUT_W (DISP_W),
      .STAGES(TREE_STAGES)
  ) u_disp (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (a_q),
      .sum_o(disp_sum)
  );

  svl_pipe #(
      .WIDTH(DISP_W),
      .DEPTH(WAIT)
  ) u_disp_wait (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (disp_sum),
      .q_o   (disp_late)
  );

  assign stat_o = '{disp: disp_late, corr_u: corr_u_q, corr_v: corr_v_q};

  `SVL_ASSERT_INIT(
      a_lanes_fit,
      P >= DISP_LANES && CORR_FIRST + CORR_LANES <= P && SIGN_FIRST >= 0 && WAIT >= 0 && GROUPS == 3 && GROUPS * GROUP == CORR_LANES)

endmodule
