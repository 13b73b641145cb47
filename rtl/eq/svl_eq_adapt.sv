// Tap adaptation: window of four error blocks, rounded step, start-up sequence.
module svl_eq_adapt
  import svl_pkg::*;
  import svl_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic restart_i,
    input cfg_eq_t cfg_i,
    input mod_e mod_i,
    input logic in_valid_i,  // block at the input port
    output logic [SEQ_W-1:0] in_seq_o,  // its number among valid blocks
    input side_t err_side_i,  // error block at accumulation
    input logic live_i,  // its input block came after restart
    input eq_tag_t tag_i,
    input grad_t [FILTERS-1:0][EQ_TAPS-1:0] grad_i,
    input blk_stat_t blk_stat_i,  // statistics of its input block
    input logic signed [15:0] centroid_i,
    output tap_bank_t tap_o,
    output eq_phase_e phase_o,
    output logic gen_o,
    output logic tap_load_o,  // tap_o changed at the last edge
    output stat_eq_t stat_o
);

  `include "svl_assert.svh"

  localparam int WINDOW = 4;
  localparam int COUNT_W = 16;
  localparam int SHIFT_W = 5;
  localparam int WIDE_W = GRAD_W + 5;  // room for a rounding constant of 2^30
  localparam int SUM_W = TAP_W + 3;  // a step of more than SUM_W - 1 bits saturates any tap
  localparam int RUN_W = 8;
  localparam int DISP_SUM_W = DISP_W + 2;
  localparam int GUARD_W = 12;  // eight window sums, -1536..1536
  localparam int GUARD_COUNT_W = 3;  // wraps after eight updates

  function automatic logic [GRAD_W-1:0] round_shift(logic [GRAD_W-1:0] value,
                                                    logic [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'($signed(value));
    if (shift != '0) begin
      wide = wide + (WIDE_W'(1) <<< (shift - 1'b1));
    end
    wide = wide >>> shift;
    return wide[GRAD_W-1:0];
  endfunction

  function automatic logic [TAP_W-1:0] add_sat(logic [TAP_W-1:0] tap, logic [GRAD_W-1:0] step);
    logic signed [SUM_W-1:0] sum;
    logic far;
    far = step[GRAD_W-1:SUM_W-2] != {(GRAD_W - SUM_W + 2) {step[GRAD_W-1]}};
    sum = SUM_W'($signed(tap)) + SUM_W'($signed(step[SUM_W-2:0]));
    if (far ? !step[GRAD_W-1] : sum > SUM_W'((1 << (TAP_W - 1)) - 1)) begin
      return {1'b0, {(TAP_W - 1) {1'b1}}};
    end else if (far || sum < -SUM_W'(1 << (TAP_W - 1))) begin
      return {1'b1, {(TAP_W - 1) {1'b0}}};
    end
    return sum[TAP_W-1:0];
  endfunction

  // WORKING CONFIGURATION
  logic    primed_q;
  logic    epoch_q;
  cfg_eq_t cfg_q;
  mod_e    mod_q;
  logic    load;
  cfg_eq_t cfg_now;
  mod_e    mod_now;

  assign load = err_side_i.valid && (!primed_q || err_side_i.epoch != epoch_q);
  assign cfg_now = load ? cfg_i : cfg_q;
  assign mod_now = load ? mod_i : mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      epoch_q  <= 1'b0;
      cfg_q    <= '0;
      mod_q    <= MOD_QPSK;
    end else if (load) begin
      primed_q <= 1'b1;
      epoch_q  <= err_side_i.epoch;
      cfg_q    <= cfg_i;
      mod_q    <= mod_i;
    end
  end

  // WINDOW STATISTICS
  logic [DISP_SUM_W-1:0] disp_acc_q;
  logic [DISP_SUM_W-1:0] disp_sum;
  logic [          15:0] dispersion;
  logic                  converged;

  assign disp_sum   = disp_acc_q + DISP_SUM_W'(blk_stat_i.disp);
  assign dispersion = disp_sum[DISP_SUM_W-1-:16];
  assign converged  = dispersion < cfg_now.conv_thresh;

  // CORRELATION GUARD
  // The guard keeps GA_d + GB_d (u) and GA_d - GB_d (v), because |GA_d| + |GB_d| is the larger
  // of their magnitudes, so the test needs no adder after the sums. guard_*_q hold the sums of
  // the updates since the last test. open_*_q add the blocks of the open window to them as they
  // arrive, so the test only adds the completing block.
  logic [         LAGS-1:0][GUARD_W-1:0] guard_u_q;
  logic [         LAGS-1:0][GUARD_W-1:0] guard_v_q;
  logic [         LAGS-1:0][GUARD_W-1:0] open_u_q;
  logic [         LAGS-1:0][GUARD_W-1:0] open_v_q;
  logic [GUARD_COUNT_W-1:0]              guard_count_q;
  logic [         LAGS-1:0][GUARD_W-1:0] guard_u_sum;
  logic [         LAGS-1:0][GUARD_W-1:0] guard_v_sum;
  logic [         LAGS-1:0]              corr_over;
  logic [      GUARD_W-1:0]              corr_limit;
  logic [      GUARD_W-1:0]              corr_floor;

  // Sign extension is spelled out because Verilator 5.052 zero-extends a cast of $signed on an
  // element of a signed two-dimensional struct member.
  function automatic logic [GUARD_W-1:0] widen(logic [CORR_W-1:0] value);
    return {{(GUARD_W - CORR_W) {value[CORR_W-1]}}, value};
  endfunction

  function automatic logic outside(logic [GUARD_W-1:0] value, logic [GUARD_W-1:0] limit,
                                   logic [GUARD_W-1:0] floor);
    return $signed(value) > $signed(limit) || $signed(value) < $signed(floor);
  endfunction

  // M * 65536 > 1536 * corr_thresh holds exactly when some lag's M exceeds
  // (3 * corr_thresh) >> 7, which needs no maximum over the lags. The limit and its negation
  // are loaded with the working configuration, so their adders stay off the path from the
  // error sideband.
  logic [GUARD_W-1:0] corr_limit_q;
  logic [GUARD_W-1:0] corr_floor_q;
  logic [GUARD_W-1:0] corr_limit_in;
  logic [GUARD_W-1:0] corr_floor_in;

  assign corr_limit_in = GUARD_W'((18'(cfg_i.corr_thresh) + (18'(cfg_i.corr_thresh) << 1)) >> 7);
  assign corr_floor_in = -corr_limit_in;
  assign corr_limit = load ? corr_limit_in : corr_limit_q;
  assign corr_floor = load ? corr_floor_in : corr_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_limit_q <= '0;
      corr_floor_q <= '0;
    end else if (load) begin
      corr_limit_q <= corr_limit_in;
      corr_floor_q <= corr_floor_in;
    end
  end

  always_comb begin
    for (int d = 0; d < LAGS; d++) begin
      guard_u_sum[d] = open_u_q[d] + widen(blk_stat_i.corr_u[d]);
      guard_v_sum[d] = open_v_q[d] + widen(blk_stat_i.corr_v[d]);
      corr_over[d] = outside(guard_u_sum[d], corr_limit, corr_floor) ||
          outside(guard_v_sum[d], corr_limit, corr_floor);
    end
  end

  // PHASE DECISION
  // The sequence is decided in error order: acc_phase_q changes as soon as a
  // window completes, and the filters follow when the block LEAD valid blocks
  // after the completing block's input block arrives.
  eq_phase_e               acc_phase_q;
  logic                    acc_gen_q;
  logic      [COUNT_W-1:0] count_q;  // updates in this phase, saturating
  logic      [COUNT_W-1:0] count_next;
  logic      [  RUN_W-1:0] run_q;  // passing X-only updates in a row
  logic      [  RUN_W-1:0] run_pass;
  logic      [        7:0] restarts_q;
  logic      [        7:0] reseeds_q;
  logic                    qam;
  eq_phase_e               phase_next;
  logic                    seed;
  logic                    restart_x;
  logic                    count_clear;
  logic                    guard_on;  // updates take part in the guard
  logic                    guard_test;  // the eighth of them
  logic                    correlated;

  assign count_next = (count_q == '1) ? count_q : count_q + 1'b1;
  assign run_pass = !converged ? '0 : (run_q == '1) ? run_q : run_q + 1'b1;
  assign qam = mod_now == MOD_16QAM;
  assign guard_on = acc_phase_q != PH_CMA_X;
  assign guard_test = guard_on && guard_count_q == '1;
  assign correlated = guard_test && cfg_now.corr_thresh != '0 && |corr_over;

  always_comb begin
    phase_next = acc_phase_q;
    seed = 1'b0;
    restart_x = 1'b0;
    unique case (acc_phase_q)
      PH_CMA_X: begin
        if (cfg_now.conv_count == '0) begin
          seed = count_next >= cfg_now.cma_x_updates;
        end else if (run_pass >= cfg_now.conv_count) begin
          seed = 1'b1;
        end else begin
          restart_x = count_next >= cfg_now.cma_x_updates;
        end
        if (seed) phase_next = PH_CMA_XY;
      end
      PH_CMA_XY: begin
        if (correlated) begin
          seed = 1'b1;
        end else if (count_next >= cfg_now.cma_xy_updates) begin
          if (qam) begin
            phase_next = PH_RDE;
          end else if (cfg_now.dd_en) begin
            phase_next = PH_DD;
          end
        end
      end
      PH_RDE: begin
        if (correlated) begin
          seed = 1'b1;
          phase_next = PH_CMA_XY;
        end else if (!qam) begin
          phase_next = PH_CMA_XY;
        end else if (count_next >= cfg_now.rde_updates && cfg_now.dd_en) begin
          phase_next = PH_DD;
        end
      end
      default: begin
        if (correlated) begin
          seed = 1'b1;
          phase_next = PH_CMA_XY;
        end else if (!cfg_now.dd_en) begin
          phase_next = qam ? PH_RDE : PH_CMA_XY;
        end
      end
    endcase
  end

  assign count_clear = seed || restart_x || (acc_phase_q == PH_CMA_XY && phase_next == PH_RDE);

  // WINDOW
  logic      [        1:0]              fill_q;
  logic                                 take;
  logic                                 full;
  grad_t     [FILTERS-1:0][EQ_TAPS-1:0] acc_q;
  logic                                 step1_q;  // window sum held in sum_q
  logic                                 step2_q;  // rounded step held in step_q
  grad_t     [FILTERS-1:0][EQ_TAPS-1:0] sum_q;
  grad_t     [FILTERS-1:0][EQ_TAPS-1:0] step_q;
  logic      [SHIFT_W-1:0]              shift_q;
  eq_phase_e                            from1_q;  // phase of the window
  eq_phase_e                            from2_q;
  eq_phase_e                            next1_q;
  eq_phase_e                            next2_q;
  logic      [  SEQ_W-1:0]              target1_q;  // first input block to use the update
  logic      [  SEQ_W-1:0]              target2_q;
  logic                                 gen1_q;
  logic                                 gen2_q;
  logic                                 seed1_q;
  logic                                 seed2_q;
  logic                                 restart1_q;
  logic                                 restart2_q;
  logic      [        1:0]              start1_q;  // (restart number - 1) mod 4
  logic      [        1:0]              start2_q;

  logic                                 update;  // full and not frozen

  assign take = err_side_i.valid && live_i && tag_i.valid && tag_i.phase == acc_phase_q &&
      tag_i.gen == acc_gen_q;
  assign full = take && fill_q == 2'(WINDOW - 1);
  assign update = full && !cfg_now.freeze;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      step1_q     <= 1'b0;
      step2_q     <= 1'b0;
      acc_phase_q <= PH_CMA_X;
      acc_gen_q   <= 1'b0;
      count_q     <= '0;
      run_q       <= '0;
      restarts_q  <= '0;
      reseeds_q   <= '0;
    end else if (restart_i) begin
      fill_q      <= '0;
      step1_q     <= 1'b0;
      step2_q     <= 1'b0;
      acc_phase_q <= PH_CMA_X;
      acc_gen_q   <= 1'b0;
      count_q     <= '0;
      run_q       <= '0;
      restarts_q  <= '0;
      reseeds_q   <= '0;
    end else begin
      if (take) fill_q <= fill_q + 1'b1;
      step1_q <= update;
      step2_q <= step1_q;
      if (update) begin
        acc_phase_q <= phase_next;
        acc_gen_q   <= acc_gen_q ^ (seed || restart_x);
        count_q     <= count_clear ? '0 : count_next;
        run_q       <= (acc_phase_q == PH_CMA_X && !seed && !restart_x) ? run_pass : '0;
        restarts_q  <= restarts_q + 8'(restart_x);
        reseeds_q   <= reseeds_q + 8'(seed && guard_on);
      end
    end
  end

  // GUARD SUMS
  // A count of zero stands for zero sums, so a seed, a restart or the test clears only the
  // count and the wide sums keep off the path of the decision. The test wraps the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_count_q <= '0;
    end else if (restart_i) begin
      guard_count_q <= '0;
    end else if (update) begin
      if (seed || restart_x) begin
        guard_count_q <= '0;
      end else if (guard_on) begin
        guard_count_q <= guard_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update && guard_on) begin
      guard_u_q <= guard_u_sum;
      guard_v_q <= guard_v_sum;
    end
  end

  // The first block of a window starts from the guard sums.
  logic [LAGS-1:0][GUARD_W-1:0] open_u_base;
  logic [LAGS-1:0][GUARD_W-1:0] open_v_base;

  always_comb begin
    for (int d = 0; d < LAGS; d++) begin
      open_u_base[d] = (fill_q != '0) ? open_u_q[d] : (guard_count_q != '0) ? guard_u_q[d] : '0;
      open_v_base[d] = (fill_q != '0) ? open_v_q[d] : (guard_count_q != '0) ? guard_v_q[d] : '0;
    end
  end

  // The first block of a window overwrites the sums, so they need no reset.
  always_ff @(posedge clk_i) begin
    if (take) begin
      disp_acc_q <= (fill_q == '0) ? DISP_SUM_W'(blk_stat_i.disp) : disp_sum;
      for (int d = 0; d < LAGS; d++) begin
        open_u_q[d] <= open_u_base[d] + widen(blk_stat_i.corr_u[d]);
        open_v_q[d] <= open_v_base[d] + widen(blk_stat_i.corr_v[d]);
      end
    end
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        if (take) begin
          if (fill_q == '0) begin
            acc_q[f][t] <= grad_i[f][t];
          end else begin
            acc_q[f][t].re <= acc_q[f][t].re + grad_i[f][t].re;
            acc_q[f][t].im <= acc_q[f][t].im + grad_i[f][t].im;
          end
        end
        sum_q[f][t].re  <= acc_q[f][t].re + grad_i[f][t].re;
        sum_q[f][t].im  <= acc_q[f][t].im + grad_i[f][t].im;
        step_q[f][t].re <= round_shift(sum_q[f][t].re, shift_q);
        step_q[f][t].im <= round_shift(sum_q[f][t].im, shift_q);
      end
    end
    if (update) begin
      unique case (acc_phase_q)
        PH_DD:   shift_q <= cfg_now.mu_dd_shift;
        PH_RDE:  shift_q <= cfg_now.mu_rde_shift;
        default: shift_q <= cfg_now.mu_cma_shift;
      endcase
      from1_q    <= acc_phase_q;
      next1_q    <= phase_next;
      gen1_q     <= acc_gen_q ^ (seed || restart_x);
      seed1_q    <= seed;
      restart1_q <= restart_x;
      start1_q   <= restarts_q[1:0];
      target1_q  <= tag_i.seq + SEQ_W'(LEAD);
    end
    from2_q    <= from1_q;
    next2_q    <= next1_q;
    gen2_q     <= gen1_q;
    seed2_q    <= seed1_q;
    restart2_q <= restart1_q;
    start2_q   <= start1_q;
    target2_q  <= target1_q;
  end

  // NEW TAP SET
  // A parked set is the base of the next one, registered a cycle ahead (base_q). It can
  // only still be parked here when the input stalls for longer than the EB ever does.
  tap_bank_t tap_q;
  tap_bank_t pend_tap_q;
  logic      pend_q;
  tap_bank_t base_q;
  tap_bank_t tap_new;

  always_comb begin
    tap_new = base_q;
    for (int f = 0; f < FILTERS; f++) begin
      if (from2_q != PH_CMA_X || f == F_XX || f == F_XY) begin
        for (int t = 0; t < EQ_TAPS; t++) begin
          tap_new[f][t].re = add_sat(base_q[f][t].re, step_q[f][t].re);
          tap_new[f][t].im = add_sat(base_q[f][t].im, step_q[f][t].im);
        end
      end
    end

    // X restart from start r
    if (restart2_q) begin
      tap_new[F_XX] = '0;
      tap_new[F_XY] = '0;
      tap_new[F_XX][EQ_CENTRE].re = TAP_W'(START_XX);
      unique case (start2_q)
        2'd0: tap_new[F_XY][EQ_CENTRE].re = TAP_W'(START_XY);
        2'd1: tap_new[F_XY][EQ_CENTRE].im = TAP_W'(START_XY);
        2'd2: tap_new[F_XY][EQ_CENTRE].re = -TAP_W'(START_XY);
        default: tap_new[F_XY][EQ_CENTRE].im = -TAP_W'(START_XY);
      endcase
    end

    // Y seeded from the updated X filters, conjugated and time reversed
    if (seed2_q) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap_new[F_YY][t].re = tap_new[F_XX][EQ_TAPS-1-t].re;
        tap_new[F_YY][t].im = neg_sat(tap_new[F_XX][EQ_TAPS-1-t].im);
        tap_new[F_YX][t].re = neg_sat(tap_new[F_XY][EQ_TAPS-1-t].re);
        tap_new[F_YX][t].im = tap_new[F_XY][EQ_TAPS-1-t].im;
      end
    end
  end

  // FILTER TAPS
  // Without idles the target block is at the input port in the cycle the new set
  // is ready. An idle in between parks the set for a cycle or two.
  logic      [  SEQ_W-1:0] seq_q;
  logic                    now;
  eq_phase_e               pend_phase_q;
  logic                    pend_gen_q;
  logic      [  SEQ_W-1:0] pend_target_q;
  logic                    release_now;
  eq_phase_e               phase_q;
  logic                    gen_q;
  logic                    tap_load_q;
  logic      [COUNT_W-1:0] updates_q;

  assign now = step2_q && in_valid_i && seq_q == target2_q;
  assign release_now = pend_q && (step2_q || (in_valid_i && seq_q == pend_target_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (in_valid_i) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else if (restart_i) begin
      pend_q <= 1'b0;
    end else if (step2_q) begin
      pend_q <= !now;
    end else if (release_now) begin
      pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step2_q) begin
      pend_tap_q    <= tap_new;
      pend_phase_q  <= next2_q;
      pend_gen_q    <= gen2_q;
      pend_target_q <= target2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q      <= TAP_RESET;
      phase_q    <= PH_CMA_X;
      gen_q      <= 1'b0;
      updates_q  <= '0;
      tap_load_q <= 1'b0;
    end else if (restart_i) begin
      tap_q      <= TAP_RESET;
      phase_q    <= PH_CMA_X;
      gen_q      <= 1'b0;
      updates_q  <= '0;
      tap_load_q <= 1'b0;
    end else begin
      tap_load_q <= now || release_now;
      if (now) begin
        tap_q     <= tap_new;
        phase_q   <= next2_q;
        gen_q     <= gen2_q;
        updates_q <= updates_q + (release_now ? COUNT_W'(2) : COUNT_W'(1));
      end else if (release_now) begin
        tap_q     <= pend_tap_q;
        phase_q   <= pend_phase_q;
        gen_q     <= pend_gen_q;
        updates_q <= updates_q + 1'b1;
      end
    end
  end

  // TAP BASE
  always_ff @(posedge clk_i) begin
    base_q <= pend_q ? pend_tap_q : tap_q;
  end

  assign in_seq_o = seq_q;
  assign tap_o = tap_q;
  assign phase_o = phase_q;
  assign gen_o = gen_q;
  assign tap_load_o = tap_load_q;
  assign stat_o = '{
          phase: {1'b0, phase_q},
          updates: updates_q,
          restarts: restarts_q,
          reseeds: reseeds_q,
          centroid: centroid_i
      };

  `SVL_ASSERT(a_err_epoch_pairs,
              !(live_i && tag_i.valid && err_side_i.valid) || err_side_i.epoch == tag_i.epoch,
              clk_i, rst_ni)
  `SVL_ASSERT(a_rde_only_qam, !(update && acc_phase_q == PH_CMA_XY && phase_next == PH_RDE) || qam,
              clk_i, rst_ni)
  `SVL_ASSERT(a_window_spacing, !(step1_q && full), clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_lead_fits, LEAD < (1 << SEQ_W))
  `SVL_ASSERT(a_base_held, !step2_q || base_q == (pend_q ? pend_tap_q : tap_q), clk_i, rst_ni)
  `SVL_ASSERT(a_target_ahead, !step2_q || SEQ_W'(target2_q - seq_q) < SEQ_W'(LEAD), clk_i, rst_ni)

endmodule
