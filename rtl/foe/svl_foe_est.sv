// Fourth-power differential frequency estimate, windowed and smoothed.
module svl_foe_est
  import svl_pkg::*;
  import svl_foe_pkg::*;
#(
    parameter int P = 32
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               restart_i,
    input  logic               en_i,
    input  logic [        3:0] win_log2_i,
    input  logic [        3:0] avg_shift_i,
    input  sym_t [      P-1:0] x_i,          // input port of the unit
    input  sym_t [      P-1:0] y_i,
    input  sym_t [      P-1:0] x_prev_i,     // copy of x_i for the earlier symbol
    input  sym_t [      P-1:0] y_prev_i,
    input  logic               valid_i,
    input  logic               epoch_i,
    input  logic               usable_i,
    output logic [PHASE_W-1:0] dw_o
);

  `include "svl_assert.svh"

  localparam int LANES = 2 * P;
  localparam int TREE_STAGES = 4;
  localparam int FRONT = 3 + TREE_STAGES;  // valid blocks from input to accumulation
  localparam int RESULT = 2 + 1 + CORDIC_ITER / CORDIC_PER_STAGE;  // window sum to CORDIC output
  localparam int SH_W = $clog2(WSUM_W);
  localparam int D_W = 2 * SYM_W + 1;
  localparam int S_W = 2 * D1_W + 1;
  localparam int Q_W = 2 * S1_W;

  typedef struct packed {
    logic signed [D1_W-1:0] re;
    logic signed [D1_W-1:0] im;
  } d1_t;

  typedef struct packed {
    logic signed [S1_W-1:0] re;
    logic signed [S1_W-1:0] im;
  } s1_t;

  typedef struct packed {
    logic live;    // entered after the last restart
    logic usable;
    logic epoch;
  } flag_t;

  // Window result on its way through normalization and CORDIC.
  typedef struct packed {
    logic       valid;
    logic       load;
    logic       empty;
    logic [3:0] avg_shift;
  } result_t;

  function automatic d1_t diff(sym_t a, sym_t b);
    logic signed [D_W-1:0] re;
    logic signed [D_W-1:0] im;
    d1_t r;
    re = $signed(a.re) * $signed(b.re) + $signed(a.im) * $signed(b.im) +
        (D_W'(1) <<< (DIFF_SHIFT - 1));
    im = $signed(a.im) * $signed(b.re) - $signed(a.re) * $signed(b.im) +
        (D_W'(1) <<< (DIFF_SHIFT - 1));
    r.re = D1_W'(re >>> DIFF_SHIFT);
    r.im = D1_W'(im >>> DIFF_SHIFT);
    return r;
  endfunction

  function automatic s1_t square_d(d1_t a);
    logic signed [S_W-1:0] re;
    logic signed [S_W-1:0] im;
    s1_t r;
    re = $signed(a.re) * $signed(a.re) - $signed(a.im) * $signed(a.im) +
        (S_W'(1) <<< (SQ_SHIFT - 1));
    im = (($signed(a.re) * $signed(a.im)) <<< 1) + (S_W'(1) <<< (SQ_SHIFT - 1));
    r.re = S1_W'(re >>> SQ_SHIFT);
    r.im = S1_W'(im >>> SQ_SHIFT);
    return r;
  endfunction

  function automatic logic [Q1_W-1:0] square_s_re(s1_t a);
    logic signed [Q_W-1:0] re;
    re = $signed(a.re) * $signed(a.re) - $signed(a.im) * $signed(a.im) +
        (Q_W'(1) <<< (SQ_SHIFT - 1));
    return Q1_W'(re >>> SQ_SHIFT);
  endfunction

  function automatic logic [Q1_W-1:0] square_s_im(s1_t a);
    logic signed [Q_W-1:0] im;
    im = (($signed(a.re) * $signed(a.im)) <<< 1) + (Q_W'(1) <<< (SQ_SHIFT - 1));
    return Q1_W'(im >>> SQ_SHIFT);
  endfunction

  // Leading zeros of a word padded to 64 bits, halving the search each step.
  function automatic logic [SH_W-1:0] leading_zeros(logic [63:0] v);
    logic [63:0] rest;
    logic [SH_W-1:0] n;
    rest = v;
    n = '0;
    for (int width = 32; width >= 1; width /= 2) begin
      if ((rest >> (64 - width)) == '0) begin
        n = n + SH_W'(width);
        rest = rest << width;
      end
    end
    return n;
  endfunction

  // DIFFERENTIAL PRODUCTS
  // The whole estimate shifts on valid input blocks only, so an idle cycle never
  // moves the block from which a new estimate applies.
  logic             step;
  sym_t [      1:0] prev_q;  // last symbol of the previous valid block, X and Y
  d1_t  [LANES-1:0] d1_q;

  assign step = valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q <= '0;
    end else if (step) begin
      prev_q <= {y_prev_i[P-1], x_prev_i[P-1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      d1_q[0] <= diff(x_i[0], prev_q[0]);
      d1_q[P] <= diff(y_i[0], prev_q[1]);
      for (int k = 1; k < P; k++) begin
        d1_q[k]   <= diff(x_i[k], x_prev_i[k-1]);
        d1_q[P+k] <= diff(y_i[k], y_prev_i[k-1]);
      end
    end
  end

  // FOURTH POWERS
  // The squares are held twice, one copy for each part of the fourth power, and
  // kept apart in synthesis, because one register cannot drive all three
  // products in a cycle at P = 96.
  (* keep *) s1_t [LANES-1:0] s1_re_q;
  (* keep *) s1_t [LANES-1:0] s1_im_q;
  logic [LANES-1:0][Q1_W-1:0] q1_re_q;
  logic [LANES-1:0][Q1_W-1:0] q1_im_q;

  always_ff @(posedge clk_i) begin
    if (step) begin
      for (int k = 0; k < LANES; k++) begin
        s1_re_q[k] <= square_d(d1_q[k]);
        s1_im_q[k] <= square_d(d1_q[k]);
        q1_re_q[k] <= square_s_re(s1_re_q[k]);
        q1_im_q[k] <= square_s_im(s1_im_q[k]);
      end
    end
  end

  // BLOCK SUM
  logic [BLK_W-1:0] blk_re;
  logic [BLK_W-1:0] blk_im;

  svl_sum_tree #(
      .N     (LANES),
      .IN_W  (Q1_W),
      .OUT_W (BLK_W),
      .STAGES(TREE_STAGES)
  ) u_tree_re (
      .clk_i(clk_i),
      .en_i (step),
      .d_i  (q1_re_q),
      .sum_o(blk_re)
  );

  svl_sum_tree #(
      .N     (LANES),
      .IN_W  (Q1_W),
      .OUT_W (BLK_W),
      .STAGES(TREE_STAGES)
  ) u_tree_im (
      .clk_i(clk_i),
      .en_i (step),
      .d_i  (q1_im_q),
      .sum_o(blk_im)
  );

  // Restart kills the blocks already inside. The block arriving with it stays live.
  flag_t [FRONT-1:0] flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else begin
      if (step) begin
        flag_q <= {flag_q[FRONT-2:0], flag_t'{1'b1, usable_i, epoch_i}};
      end
      if (restart_i) begin
        for (int k = 0; k < FRONT; k++) begin
          if (k > 0 || !step) flag_q[k].live <= 1'b0;
        end
      end
    end
  end

  // ACCUMULATION STAGE CONFIGURATION
  flag_t       blk;
  logic        take;
  logic        primed_q;
  logic        epoch_q;
  logic        en_q;
  logic  [3:0] win_q;
  logic  [3:0] avg_q;
  logic        load_cfg;
  logic        en_now;
  logic  [3:0] win_now;
  logic  [3:0] avg_now;

  assign blk = flag_q[FRONT-1];
  assign take = step && blk.live;
  assign load_cfg = take && (!primed_q || blk.epoch != epoch_q);
  assign en_now = load_cfg ? en_i : en_q;
  assign win_now = load_cfg ? win_log2_i : win_q;
  assign avg_now = load_cfg ? avg_shift_i : avg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      epoch_q  <= 1'b0;
      en_q     <= 1'b0;
      win_q    <= '0;
      avg_q    <= '0;
    end else if (load_cfg) begin
      primed_q <= 1'b1;
      epoch_q  <= blk.epoch;
      en_q     <= en_i;
      win_q    <= win_log2_i;
      avg_q    <= avg_shift_i;
    end
  end

  // WINDOW
  // A count of zero means no window is open, after hold and after a full window.
  est_state_e                 state_q;
  logic       [WIN_CNT_W-1:0] count_q;
  logic                       empty_q;  // count_q is zero, kept apart for the accumulator select
  logic       [   WSUM_W-1:0] acc_re_q;
  logic       [   WSUM_W-1:0] acc_im_q;
  logic                       hold;
  logic                       open;
  est_state_e                 kind;
  logic       [WIN_CNT_W-1:0] count_next;
  logic       [WIN_CNT_W-1:0] length;
  logic       [   WSUM_W-1:0] sum_re;
  logic       [   WSUM_W-1:0] sum_im;
  logic                       done;

  assign hold = take && (!en_now || !blk.usable);
  assign open = empty_q || load_cfg;
  assign kind = (state_q == EST_HOLD) ? EST_ACQUIRE : state_q;
  assign count_next = open ? WIN_CNT_W'(1) : count_q + 1'b1;
  assign length = (kind == EST_ACQUIRE) ? WIN_CNT_W'(4) << win_now : WIN_CNT_W'(1) << win_now;
  assign sum_re = open ? WSUM_W'($signed(blk_re)) : acc_re_q + WSUM_W'($signed(blk_re));
  assign sum_im = open ? WSUM_W'($signed(blk_im)) : acc_im_q + WSUM_W'($signed(blk_im));
  assign done = take && !hold && count_next == length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EST_HOLD;
      count_q <= '0;
      empty_q <= 1'b1;
    end else if (restart_i || hold) begin
      state_q <= EST_HOLD;
      count_q <= '0;
      empty_q <= 1'b1;
    end else if (take) begin
      state_q <= done ? EST_TRACK : kind;
      count_q <= done ? '0 : count_next;
      empty_q <= done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_re_q <= sum_re;
      acc_im_q <= sum_im;
    end
  end

  // NORMALIZATION
  // Both parts shift by the smaller count of redundant sign bits, which keeps the angle.
  result_t [RESULT:0] result_q;
  logic [WSUM_W-1:0] win_re_q;
  logic [WSUM_W-1:0] win_im_q;
  logic [SH_W-1:0] shift_q;
  logic [WSUM_W-1:0] norm_re_q;
  logic [WSUM_W-1:0] norm_im_q;
  logic [SH_W-1:0] common;
  logic [NORM_W-1:0] x0_q;
  logic [NORM_W-1:0] y0_q;

  // A bit that differs from its own sign bit in either part ends the run of
  // redundant sign bits that both parts share, which is the smaller count. The
  // padding caps the count at WSUM_W - 1.
  always_comb begin
    logic [63:0] differ;
    differ = '1;
    for (int i = 0; i < WSUM_W - 1; i++) begin
      differ[63-(WSUM_W-2)+i] = (win_re_q[i] ^ win_re_q[WSUM_W-1]) |
          (win_im_q[i] ^ win_im_q[WSUM_W-1]);
    end
    common = leading_zeros(differ);
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      win_re_q <= sum_re;
      win_im_q <= sum_im;
      shift_q <= common;
      norm_re_q <= win_re_q;
      norm_im_q <= win_im_q;
      x0_q <= NORM_W'((norm_re_q << shift_q) >> (WSUM_W - NORM_W));
      y0_q <= NORM_W'((norm_im_q << shift_q) >> (WSUM_W - NORM_W));
    end
  end

  // Result flags ride along; hold and restart discard every window in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (restart_i || hold) begin
      result_q <= '0;
    end else if (step) begin
      result_q[0] <= '{valid: done, load: kind == EST_ACQUIRE, empty: 1'b0, avg_shift: avg_now};
      result_q[1] <= result_q[0];
      result_q[1].empty <= win_re_q == '0 && win_im_q == '0;
      for (int k = 2; k <= RESULT; k++) begin
        result_q[k] <= result_q[k-1];
      end
    end
  end

  // ANGLE
  logic [ANGLE_W-1:0] z;
  logic [PHASE_W-1:0] angle_next;
  logic signed [PHASE_W-1:0] angle_q;
  result_t angle_flag_q;

  // Only the angle is wanted.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [CORDIC_W-1:0] x_unused;
  logic signed [CORDIC_W-1:0] y_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  svl_cordic #(
      .ITER     (CORDIC_ITER),
      .PER_STAGE(CORDIC_PER_STAGE),
      .FOLD_REG (1'b1),
      .IN_W     (NORM_W),
      .WORK_W   (CORDIC_W)
  ) u_cordic (
      .clk_i(clk_i),
      .en_i (step),
      .x_i  (x0_q),
      .y_i  (y0_q),
      .z_i  ('0),
      .x_o  (x_unused),
      .y_o  (y_unused),
      .z_o  (z)
  );

  assign angle_next = step ? PHASE_W'((z + ANGLE_W'(8)) >> (ANGLE_W - PHASE_W)) : angle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_q <= '0;
    end else begin
      angle_q <= angle_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_flag_q <= '0;
    end else if (restart_i || hold) begin
      angle_flag_q <= '0;
    end else if (step) begin
      angle_flag_q <= result_q[RESULT];
    end
  end

  // SMOOTHING
  // est holds 4*dw in one turn and wraps with every add. A wider est can drift
  // past +/-pi, and dw then takes the quarter-turn alias of the offset.
  localparam int DIFF_W = EST_W;

  logic signed [EST_W-1:0] est_q;
  logic signed [DIFF_W-1:0] diff_q;  // angle_q less est_q, modulo one turn
  logic signed [DIFF_W-1:0] step_size;
  logic round_up;
  logic update;
  logic [PHASE_W-1:0] dw_q;

  // The difference is kept in a register of its own and moved on together with
  // est and the angle, so the update is a shift and one add. The next
  // difference takes the same step through a carry-save form.
  assign update = step && !restart_i && !hold && angle_flag_q.valid && !angle_flag_q.load &&
      !angle_flag_q.empty;
  assign step_size = diff_q >>> angle_flag_q.avg_shift;
  assign round_up = angle_flag_q.avg_shift != '0 && diff_q[5'(angle_flag_q.avg_shift)-5'd1];

  // DIFFERENCE OPERANDS
  // The next angle enters as z with its rounding split off, (z >> 3) + z[3]
  // in units of 2^-16 of a turn, so no carry chain precedes the one of the
  // difference.
  logic [DIFF_W-1:0] base;  // est after this cycle, low bits
  logic [DIFF_W-1:0] less;  // subtracted step, ones' complement
  logic [DIFF_W-1:0] angle_high;
  logic [DIFF_W-1:0] angle_low;  // rounding of z and the carries of both complements
  logic [DIFF_W-1:0] first_sum;
  logic [DIFF_W-1:0] first_carry;
  logic [DIFF_W-1:0] second_sum;
  logic [DIFF_W-1:0] second_carry;
  logic [DIFF_W-1:0] diff_step;  // difference after a step

  always_comb begin
    if (restart_i || hold) base = '0;
    else if (angle_flag_q.valid && angle_flag_q.load && !angle_flag_q.empty)
      base = {angle_q, EST_FRAC'(0)};
    else if (angle_flag_q.valid && angle_flag_q.load) base = '0;
    else base = est_q[DIFF_W-1:0];
    less = update ? ~step_size : '0;
    angle_high = {z[ANGLE_W-1:3], 15'(0)};
    angle_low = DIFF_W'(z[3]) << 15 | DIFF_W'(update && !round_up ? 2 : 1);
    first_sum = angle_high ^ angle_low ^ ~base;
    first_carry = ((angle_high & angle_low) | (angle_high & ~base) | (angle_low & ~base)) << 1;
    second_sum = first_sum ^ first_carry ^ less;
    second_carry = ((first_sum & first_carry) | (first_sum & less) | (first_carry & less)) << 1;
    diff_step = second_sum + second_carry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q  <= '0;
      diff_q <= '0;
      dw_q   <= '0;
    end else if (restart_i || hold) begin
      est_q  <= '0;
      diff_q <= step ? diff_step : {angle_q, EST_FRAC'(0)};
      dw_q   <= '0;
    end else if (step) begin
      if (update) est_q <= est_q + EST_W'(step_size) + EST_W'(round_up);
      else if (angle_flag_q.valid && angle_flag_q.load && !angle_flag_q.empty)
        est_q <= EST_W'($signed({angle_q, EST_FRAC'(0)}));
      else if (angle_flag_q.valid && angle_flag_q.load) est_q <= '0;
      diff_q <= diff_step;
      dw_q   <= PHASE_W'($signed(est_q[EST_W-1:EST_FRAC+2])) + PHASE_W'(est_q[EST_FRAC+1]);
    end
  end

  assign dw_o = dw_q;

  `SVL_ASSERT(a_state_legal, state_q != 2'd3, clk_i, rst_ni)
  `SVL_ASSERT(a_count_bound, count_q < length || !take || open, clk_i, rst_ni)
  `SVL_ASSERT(a_empty_flag, empty_q == (count_q == '0), clk_i, rst_ni)
  // the CORDIC holds unknowns until the first blocks have passed it
  `SVL_ASSERT(a_diff_tracks, !$isunknown(angle_q)
                             |-> diff_q == DIFF_W'({angle_q, EST_FRAC'(0)}) - est_q[DIFF_W-1:0],
              clk_i, rst_ni)
  `SVL_ASSERT(a_prev_copy, valid_i |-> x_prev_i == x_i && y_prev_i == y_i, clk_i, rst_ni)

endmodule
