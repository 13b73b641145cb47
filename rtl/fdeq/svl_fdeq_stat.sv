// Dispersion and X/Y correlation guard of marked output blocks, queued for the sequence decision.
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
    input  logic             decide_i,   // decision of the oldest queued block
    input  logic             joint_i,    // the decision is outside X-only CMA
    input  logic             clear_i,    // change of the update epoch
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
  localparam int SPAN = FD_HISTORY + P;  // signs of one marked block
  localparam int GROUP = 8;
  localparam int GROUPS = J / GROUP;
  localparam int PART_W = $clog2(GROUP + 1);
  localparam int PART_A_W = PART_W + 1;  // rr + ii of a group
  localparam int PART_B_W = PART_W + 1;  // ir - ri of a group, signed
  localparam int COUNT_W = $clog2(2 * J + 1);
  localparam int AB_W = $clog2(2 * J + 1) + 1;  // A and B, signed
  localparam int GUARD_W = $clog2(64 * J + 1) + 1;  // guard sums, signed
  localparam int MAX_IN = 68;  // lags padded to a multiple of four
  localparam int MAX1 = MAX_IN / 4;
  localparam int MAX2 = (MAX1 + 3) / 4;
  localparam int LAG_STAGES = 8;  // queue head to M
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
  logic                               valid1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= side_i.valid;
    end
  end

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

  // SIGNS OF THE MARKED BLOCK
  // Bit i of a sign vector is symbol i - FD_HISTORY, so the tail of the previous valid block
  // sits below symbol 0.
  typedef struct packed {
    logic [SPAN-1:0] xr;
    logic [SPAN-1:0] xi;
    logic [SPAN-1:0] yr;
    logic [SPAN-1:0] yi;
  } signs_t;

  logic [FD_HISTORY-1:0] tail_xr_q;
  logic [FD_HISTORY-1:0] tail_xi_q;
  logic [FD_HISTORY-1:0] tail_yr_q;
  logic [FD_HISTORY-1:0] tail_yi_q;
  signs_t                signs;

  // The tail starts as the signs of all-zero symbols, and restart keeps it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_xr_q <= '0;
      tail_xi_q <= '0;
      tail_yr_q <= '0;
      tail_yi_q <= '0;
    end else if (valid1_q) begin
      tail_xr_q <= neg_xr_q[P-1-:FD_HISTORY];
      tail_xi_q <= neg_xi_q[P-1-:FD_HISTORY];
      tail_yr_q <= neg_yr_q[P-1-:FD_HISTORY];
      tail_yi_q <= neg_yi_q[P-1-:FD_HISTORY];
    end
  end

  assign signs = '{
          xr: {neg_xr_q, tail_xr_q},
          xi: {neg_xi_q, tail_xi_q},
          yr: {neg_yr_q, tail_yr_q},
          yi: {neg_yi_q, tail_yi_q}
      };

  // QUEUE
  // The signs are written at the first stage and the dispersion at the last, into the same
  // entry, because marked blocks are at least a round apart.
  signs_t [FD_STAT_DEPTH-1:0]       sign_queue_q;
  logic   [FD_STAT_DEPTH-1:0][15:0] disp_queue_q;
  logic   [           AW-1:0]       wr_q;
  logic   [           AW-1:0]       rd_q;
  logic   [             AW:0]       count_q;
  logic                             sign_write;
  logic                             push;

  assign sign_write = mark_q[0];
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
    if (sign_write) begin
      sign_queue_q[wr_q] <= signs;
    end
    if (push) begin
      disp_queue_q[wr_q] <= disp_q;
    end
  end

  assign empty_o = count_q == '0;

  // CORRELATION AGREEMENTS
  // The counts run freely from the oldest entry, which stands still for a round before its
  // decision. Lag d of 0 to 32 pairs X_j with Y_(j-d), and lag -d pairs Y_j with X_(j-d). Index
  // FD_MAX_LAG + d holds lag d.
  signs_t head_q;

  always_ff @(posedge clk_i) begin
    head_q <= sign_queue_q[rd_q];
  end

  function automatic logic [PART_W-1:0] count_group(logic [GROUP-1:0] first,
                                                    logic [GROUP-1:0] second);
    logic [PART_W-1:0] count;
    count = '0;
    for (int l = 0; l < GROUP; l++) begin
      count = count + PART_W'(first[l] == second[l]);
    end
    return count;
  endfunction

  logic        [FD_LAGS-1:0][GROUPS-1:0][PART_A_W-1:0] part_a_q;
  logic signed [FD_LAGS-1:0][GROUPS-1:0][PART_B_W-1:0] part_b_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d <= FD_MAX_LAG; d++) begin
      for (int g = 0; g < GROUPS; g++) begin
        int i;
        i = FD_MAX_LAG + g * GROUP;
        part_a_q[FD_MAX_LAG+d][g] <= PART_A_W'(count_group(head_q.xr[i+:GROUP], head_q.yr[i-d+:GROUP])) +
            PART_A_W'(count_group(head_q.xi[i+:GROUP], head_q.yi[i-d+:GROUP]));
        part_b_q[FD_MAX_LAG+d][g] <= PART_B_W'(count_group(head_q.xi[i+:GROUP], head_q.yr[i-d+:GROUP])) -
            PART_B_W'(count_group(head_q.xr[i+:GROUP], head_q.yi[i-d+:GROUP]));
      end
    end
    for (int d = 1; d <= FD_MAX_LAG; d++) begin
      for (int g = 0; g < GROUPS; g++) begin
        int i;
        i = FD_MAX_LAG + g * GROUP;
        part_a_q[FD_MAX_LAG-d][g] <= PART_A_W'(count_group(head_q.yr[i+:GROUP], head_q.xr[i-d+:GROUP])) +
            PART_A_W'(count_group(head_q.yi[i+:GROUP], head_q.xi[i-d+:GROUP]));
        part_b_q[FD_MAX_LAG-d][g] <= PART_B_W'(count_group(head_q.yi[i+:GROUP], head_q.xr[i-d+:GROUP])) -
            PART_B_W'(count_group(head_q.yr[i+:GROUP], head_q.xi[i-d+:GROUP]));
      end
    end
  end

  // A = 2 (rr + ii) - 2 J and B = 2 (ir - ri) over the J pairs of a lag
  logic signed [FD_LAGS-1:0][AB_W-1:0] corr_a_q;
  logic signed [FD_LAGS-1:0][AB_W-1:0] corr_b_q;

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < FD_LAGS; d++) begin
      logic [COUNT_W-1:0] agree;
      logic signed [AB_W-1:0] difference;
      agree = '0;
      difference = '0;
      for (int g = 0; g < GROUPS; g++) begin
        agree = agree + COUNT_W'(part_a_q[d][g]);
        difference = difference + AB_W'($signed(part_b_q[d][g]));
      end
      corr_a_q[d] <= AB_W'({agree, 1'b0}) - AB_W'(2 * J);
      corr_b_q[d] <= AB_W'({difference, 1'b0});
    end
  end

  // GUARD SUMS
  logic        [FD_GUARD_W-1:0]              guard_count_q;  // h
  logic signed [   FD_LAGS-1:0][GUARD_W-1:0] guard_a_q;
  logic signed [   FD_LAGS-1:0][GUARD_W-1:0] guard_b_q;
  logic signed [   FD_LAGS-1:0][GUARD_W-1:0] next_a_q;  // with the oldest entry's own sums
  logic signed [   FD_LAGS-1:0][GUARD_W-1:0] next_b_q;
  logic                                      guard_last;
  logic                                      guard_write;

  assign guard_last  = guard_count_q == '1;
  assign guard_write = restart_i || clear_i || (decide_i && joint_i);

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < FD_LAGS; d++) begin
      next_a_q[d] <= guard_a_q[d] + GUARD_W'($signed(corr_a_q[d]));
      next_b_q[d] <= guard_b_q[d] + GUARD_W'($signed(corr_b_q[d]));
    end
  end

  // An epoch change in the cycle of a decision clears the sums after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_count_q <= '0;
      guard_a_q     <= '0;
      guard_b_q     <= '0;
    end else if (restart_i || clear_i || (decide_i && joint_i && guard_last)) begin
      guard_count_q <= '0;
      guard_a_q     <= '0;
      guard_b_q     <= '0;
    end else if (decide_i && joint_i) begin
      guard_count_q <= guard_count_q + 1'b1;
      guard_a_q     <= next_a_q;
      guard_b_q     <= next_b_q;
    end
  end

  // LARGEST LAG
  function automatic logic [GUARD_W-1:0] magnitude(logic [GUARD_W-1:0] value);
    return value[GUARD_W-1] ? GUARD_W'(-$signed(value)) : value;
  endfunction

  function automatic logic [GUARD_W-1:0] max4(logic [3:0][GUARD_W-1:0] value);
    logic [GUARD_W-1:0] low;
    logic [GUARD_W-1:0] high;
    low  = (value[1] > value[0]) ? value[1] : value[0];
    high = (value[3] > value[2]) ? value[3] : value[2];
    return (high > low) ? high : low;
  endfunction

  logic [MAX_IN-1:0][GUARD_W-1:0] sum_q;  // |GA| + |GB| per lag
  logic [  MAX1-1:0][GUARD_W-1:0] max1_q;
  logic [  MAX2-1:0][GUARD_W-1:0] max2_q;
  logic [ GUARD_W-1:0]            corr_q;

  always_ff @(posedge clk_i) begin
    logic [4*MAX2-1:0][GUARD_W-1:0] padded;
    for (int d = 0; d < MAX_IN; d++) begin
      sum_q[d] <= (d < FD_LAGS) ? magnitude(next_a_q[d]) + magnitude(next_b_q[d]) : '0;
    end
    for (int g = 0; g < MAX1; g++) begin
      max1_q[g] <= max4(sum_q[4*g+:4]);
    end
    padded = '0;
    padded[MAX1-1:0] = max1_q;
    for (int g = 0; g < MAX2; g++) begin
      max2_q[g] <= max4(padded[4*g+:4]);
    end
    corr_q <= (max2_q[MAX2-1] > max4(max2_q[3:0])) ? max2_q[MAX2-1] : max4(max2_q[3:0]);
  end

  assign stat_o = '{disp: disp_queue_q[rd_q], corr: FD_CORR_W'(corr_q), last: guard_last};

  // Cycles since the oldest entry or the guard changed, for the check that M has settled.
  logic [3:0] calm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calm_q <= '0;
    end else if (pop_i || (sign_write && wr_q == rd_q) || guard_write) begin
      calm_q <= '0;
    end else if (calm_q != '1) begin
      calm_q <= calm_q + 1'b1;
    end
  end

  // ASSERTIONS
  `SVL_ASSERT(a_no_overflow, !(push && !pop_i && count_q == (AW + 1)'(FD_STAT_DEPTH)), clk_i,
              rst_ni)
  `SVL_ASSERT(a_no_underflow, !(pop_i && count_q == '0), clk_i, rst_ni)
  `SVL_ASSERT(a_head_not_overwritten, !(sign_write && count_q == (AW + 1)'(FD_STAT_DEPTH)), clk_i,
              rst_ni)
  `SVL_ASSERT(a_decide_queued, !decide_i || count_q != '0, clk_i, rst_ni)
  `SVL_ASSERT(a_decide_settled, !decide_i || calm_q >= 4'(LAG_STAGES), clk_i, rst_ni)
  `SVL_ASSERT(a_guard_bound, !decide_i || corr_q <= GUARD_W'(64 * J), clk_i, rst_ni)
  `SVL_ASSERT_INIT(
      a_lanes,
      J % GROUP == 0 && J >= FD_HISTORY && P >= FD_DISP_LANES && FD_LAGS <= MAX_IN && MAX2 <= 5 && 64 * J < (1 << FD_CORR_W))

endmodule
