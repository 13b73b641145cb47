// Dispersion and X/Y decision correlation of marked output blocks, queued for the sequence decision.
module svl_fdeq_stat
  import svl_pkg::*;
  import svl_eq_pkg::*;
  import svl_fdeq_pkg::*;
#(
    parameter int P = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             restart_i,
    input  sym_t     [P-1:0] x_i,        // output block
    input  sym_t     [P-1:0] y_i,
    input  side_t            side_i,
    input  logic             mark_i,     // marked, and not older than the last restart
    input  mod_e             mod_i,
    input  logic             pop_i,
    output fd_stat_t         stat_o,     // oldest queued block
    output logic             empty_o
);

  `include "svl_assert.svh"

  localparam int SQ_W = 2 * SYM_W - 1;  // square of a 12-bit component
  localparam int M_W = SQ_W + 1;
  localparam int DIFF_W = M_W + 1;
  localparam int V_W = 12;
  localparam int A_W = 16;
  localparam int S_W = 21;
  localparam int TREE_STAGES = 3;
  localparam int J = P - FD_CORR_FIRST;  // symbols per lag
  localparam int GROUP = 8;
  localparam int GROUPS = J / GROUP;
  localparam int PART_W = $clog2(GROUP + 1);
  localparam int COUNT_W = $clog2(J + 1);
  localparam int AB_W = COUNT_W + 3;  // A and B, signed
  localparam int MAX_IN = 36;  // lags padded to a multiple of four
  localparam int STAGES = 9;  // output port to the queue
  localparam int AW = $clog2(FD_STAT_DEPTH);

  // BLOCK MODULATION
  logic primed_q;
  logic epoch_q;
  mod_e mod_q;
  logic mod_load;
  mod_e mod_now;

  assign mod_load = side_i.valid && (!primed_q || side_i.epoch != epoch_q);
  assign mod_now  = mod_load ? mod_i : mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      epoch_q  <= 1'b0;
      mod_q    <= MOD_QPSK;
    end else if (mod_load) begin
      primed_q <= 1'b1;
      epoch_q  <= side_i.epoch;
      mod_q    <= mod_i;
    end
  end

  // MARK PIPELINE
  logic [STAGES-1:0] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (restart_i) begin
      mark_q <= '0;
    end else begin
      mark_q <= {mark_q[STAGES-2:0], mark_i && side_i.valid};
    end
  end

  // SQUARES AND SIGNS
  function automatic logic [SQ_W-1:0] square(logic signed [SYM_W-1:0] value);
    logic [SYM_W-1:0] size;
    size = value[SYM_W-1] ? SYM_W'(-value) : SYM_W'(value);
    return SQ_W'(size) * SQ_W'(size);
  endfunction

  logic [FD_DISP_LANES-1:0][SQ_W-1:0] sq_re_q;
  logic [FD_DISP_LANES-1:0][SQ_W-1:0] sq_im_q;
  logic [            P-1:0]           neg_xr_q;
  logic [            P-1:0]           neg_xi_q;
  logic [            P-1:0]           neg_yr_q;
  logic [            P-1:0]           neg_yi_q;
  mod_e                               mod1_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < FD_DISP_LANES; j++) begin
      sq_re_q[j] <= square(x_i[j].re);
      sq_im_q[j] <= square(x_i[j].im);
    end
    for (int j = 0; j < P; j++) begin
      neg_xr_q[j] <= x_i[j].re[SYM_W-1];
      neg_xi_q[j] <= x_i[j].im[SYM_W-1];
      neg_yr_q[j] <= y_i[j].re[SYM_W-1];
      neg_yi_q[j] <= y_i[j].im[SYM_W-1];
    end
    mod1_q <= mod_now;
  end

  // DISTANCE TO THE RING
  logic        [FD_DISP_LANES-1:0][   M_W-1:0] m_q;
  logic signed [FD_DISP_LANES-1:0][DIFF_W-1:0] diff_q;
  logic        [FD_DISP_LANES-1:0][   V_W-1:0] v_q;
  logic        [FD_DISP_LANES-1:0][     A_W:0] a_q;
  logic        [          M_W-1:0]             ring_q;

  // The eight low bits of the distance are truncated away.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [V_W-1:0] clip(logic signed [DIFF_W-1:0] diff);
    logic [DIFF_W-1:0] distance;
    distance = diff[DIFF_W-1] ? DIFF_W'(-diff) : DIFF_W'(diff);
    return (distance[DIFF_W-1:8] > (DIFF_W - 8)'((1 << V_W) - 1)) ? {V_W{1'b1}} : distance[V_W+7:8];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    ring_q <= (mod1_q == MOD_16QAM) ? M_W'(RING_CMA16) : M_W'(RING_QPSK);
    for (int j = 0; j < FD_DISP_LANES; j++) begin
      m_q[j]    <= M_W'(sq_re_q[j]) + M_W'(sq_im_q[j]);
      diff_q[j] <= $signed({1'b0, m_q[j]}) - $signed({1'b0, ring_q});
      v_q[j]    <= clip(diff_q[j]);
      a_q[j]    <= {1'b0, A_W'((2 * V_W)'(v_q[j]) * (2 * V_W)'(v_q[j]) >> 8)};
    end
  end

  // D is S >> 5, so the low bits of the sum are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [S_W-1:0] disp_sum;
  // verilator lint_on UNUSEDSIGNAL

  svl_sum_tree #(
      .N     (FD_DISP_LANES),
      .IN_W  (A_W + 1),
      .OUT_W (S_W),
      .STAGES(TREE_STAGES)
  ) u_disp (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (a_q),
      .sum_o(disp_sum)
  );

  logic [15:0] disp_q;

  always_ff @(posedge clk_i) begin
    disp_q <= disp_sum[S_W-1-:16];
  end

  // CORRELATION AGREEMENTS
  // Lag d of 0 to 16 pairs X_j with Y_(j-d), and lag -d pairs Y_j with X_(j-d). Index
  // FD_MAX_LAG + d holds lag d.
  logic [FD_LAGS-1:0][J-1:0] same_rr_q;
  logic [FD_LAGS-1:0][J-1:0] same_ii_q;
  logic [FD_LAGS-1:0][J-1:0] same_ir_q;  // first imaginary with second real
  logic [FD_LAGS-1:0][J-1:0] same_ri_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d <= FD_MAX_LAG; d++) begin
      for (int l = 0; l < J; l++) begin
        same_rr_q[FD_MAX_LAG+d][l] <= neg_xr_q[FD_CORR_FIRST+l] == neg_yr_q[FD_CORR_FIRST+l-d];
        same_ii_q[FD_MAX_LAG+d][l] <= neg_xi_q[FD_CORR_FIRST+l] == neg_yi_q[FD_CORR_FIRST+l-d];
        same_ir_q[FD_MAX_LAG+d][l] <= neg_xi_q[FD_CORR_FIRST+l] == neg_yr_q[FD_CORR_FIRST+l-d];
        same_ri_q[FD_MAX_LAG+d][l] <= neg_xr_q[FD_CORR_FIRST+l] == neg_yi_q[FD_CORR_FIRST+l-d];
      end
    end
    for (int d = 1; d <= FD_MAX_LAG; d++) begin
      for (int l = 0; l < J; l++) begin
        same_rr_q[FD_MAX_LAG-d][l] <= neg_yr_q[FD_CORR_FIRST+l] == neg_xr_q[FD_CORR_FIRST+l-d];
        same_ii_q[FD_MAX_LAG-d][l] <= neg_yi_q[FD_CORR_FIRST+l] == neg_xi_q[FD_CORR_FIRST+l-d];
        same_ir_q[FD_MAX_LAG-d][l] <= neg_yi_q[FD_CORR_FIRST+l] == neg_xr_q[FD_CORR_FIRST+l-d];
        same_ri_q[FD_MAX_LAG-d][l] <= neg_yr_q[FD_CORR_FIRST+l] == neg_xi_q[FD_CORR_FIRST+l-d];
      end
    end
  end

  function automatic logic [PART_W-1:0] count_group(logic [J-1:0] same, int group);
    logic [PART_W-1:0] count;
    count = '0;
    for (int l = 0; l < GROUP; l++) begin
      count = count + PART_W'(same[group*GROUP+l]);
    end
    return count;
  endfunction

  function automatic logic [COUNT_W:0] count_all(logic [GROUPS-1:0][PART_W-1:0] parts);
    logic [COUNT_W:0] count;
    count = '0;
    for (int g = 0; g < GROUPS; g++) begin
      count = count + (COUNT_W + 1)'(parts[g]);
    end
    return count;
  endfunction

  logic        [FD_LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_rr_q;
  logic        [FD_LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ii_q;
  logic        [FD_LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ir_q;
  logic        [FD_LAGS-1:0][GROUPS-1:0][PART_W-1:0] part_ri_q;
  logic        [FD_LAGS-1:0][ COUNT_W:0]             count_a_q;  // rr + ii
  logic        [FD_LAGS-1:0][ COUNT_W:0]             count_ir_q;
  logic        [FD_LAGS-1:0][ COUNT_W:0]             count_ri_q;
  logic signed [FD_LAGS-1:0][  AB_W-1:0]             corr_a_q;
  logic signed [FD_LAGS-1:0][  AB_W-1:0]             corr_b_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < FD_LAGS; d++) begin
      for (int g = 0; g < GROUPS; g++) begin
        part_rr_q[d][g] <= count_group(same_rr_q[d], g);
        part_ii_q[d][g] <= count_group(same_ii_q[d], g);
        part_ir_q[d][g] <= count_group(same_ir_q[d], g);
        part_ri_q[d][g] <= count_group(same_ri_q[d], g);
      end
      count_a_q[d]  <= count_all(part_rr_q[d]) + count_all(part_ii_q[d]);
      count_ir_q[d] <= count_all(part_ir_q[d]);
      count_ri_q[d] <= count_all(part_ri_q[d]);
      corr_a_q[d]   <= AB_W'({count_a_q[d], 1'b0}) - AB_W'(2 * J);
      corr_b_q[d]   <= AB_W'({count_ir_q[d], 1'b0}) - AB_W'({count_ri_q[d], 1'b0});
    end
  end

  // LARGEST LAG
  function automatic logic [FD_CORR_W-1:0] magnitude(logic [AB_W-1:0] value);
    return value[AB_W-1] ? FD_CORR_W'(-$signed(value)) : FD_CORR_W'(value);
  endfunction

  function automatic logic [FD_CORR_W-1:0] max4(logic [3:0][FD_CORR_W-1:0] value);
    logic [FD_CORR_W-1:0] low;
    logic [FD_CORR_W-1:0] high;
    low  = (value[1] > value[0]) ? value[1] : value[0];
    high = (value[3] > value[2]) ? value[3] : value[2];
    return (high > low) ? high : low;
  endfunction

  logic [   MAX_IN-1:0][FD_CORR_W-1:0] sum_q;  // |A| + |B| per lag
  logic [          8:0][FD_CORR_W-1:0] max1_q;
  logic [          2:0][FD_CORR_W-1:0] max2_q;
  logic [FD_CORR_W-1:0]                corr_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < MAX_IN; d++) begin
      sum_q[d] <= (d < FD_LAGS) ? magnitude(corr_a_q[d]) + magnitude(corr_b_q[d]) : '0;
    end
    for (int g = 0; g < 9; g++) begin
      max1_q[g] <= max4(sum_q[4*g+:4]);
    end
    max2_q[0] <= max4(max1_q[3:0]);
    max2_q[1] <= max4(max1_q[7:4]);
    max2_q[2] <= max1_q[8];
    corr_q    <= max4({FD_CORR_W'(0), max2_q});
  end

  // QUEUE
  fd_stat_t [FD_STAT_DEPTH-1:0] queue_q;
  logic     [           AW-1:0] wr_q;
  logic     [           AW-1:0] rd_q;
  logic     [             AW:0] count_q;
  logic                         push;

  assign push = mark_q[STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else if (restart_i) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else begin
      if (push) wr_q <= wr_q + 1'b1;
      if (pop_i) rd_q <= rd_q + 1'b1;
      count_q <= count_q + (AW + 1)'(push) - (AW + 1)'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[wr_q] <= '{disp: disp_q, corr: corr_q};
    end
  end

  assign stat_o  = queue_q[rd_q];
  assign empty_o = count_q == '0;

  // ASSERTIONS
  `SVL_ASSERT(a_no_overflow, !(push && !pop_i && count_q == (AW + 1)'(FD_STAT_DEPTH)), clk_i,
              rst_ni)
  `SVL_ASSERT(a_no_underflow, !(pop_i && count_q == '0), clk_i, rst_ni)
  `SVL_ASSERT_INIT(
      a_lanes,
      J % GROUP == 0 && J >= FD_MAX_LAG && P >= FD_DISP_LANES && FD_LAGS <= MAX_IN && 4 * J < (1 << FD_CORR_W))

endmodule
