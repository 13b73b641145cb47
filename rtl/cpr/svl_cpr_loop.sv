// Single-cycle proportional loop of the parallel DPLL with the integral-path state.
module svl_cpr_loop
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter int P = 32,
    localparam int LOG_P = $clog2(P),
    localparam int SUM_W = QW + LOG_P + 2,  // signed lane offset sum
    localparam int WSUM_W = QW + 2 * LOG_P + 1,  // signed weighted lane offset sum
    localparam int SPAN_W = LOG_P + 1 + QW,
    localparam int WSPAN_W = 2 * LOG_P + QW,
    localparam int PRE_W = QW + LOG_P + 1,  // lane error, sized for its prefix
    localparam int RAMP_COPIES = (P + COPY_LANES - 1) / COPY_LANES
) (
    input logic clk_i,
    input logic rst_ni,
    // Every input is registered here first, so the loop cycle starts from
    // registers of its own. The inputs belong to the block one stage earlier.
    // The loop reads only its own fields of the block tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input cpr_tag_t tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [P-1:0][QW-1:0] low_i,  // lane low bits c_k
    input logic [P-1:0] middle_i,  // 16QAM middle-ring lanes
    input logic [SUM_W-1:0] sum_i,  // sum of c_k - o_k
    input logic [WSUM_W-1:0] wsum_i,  // sum of (P-1-k) (c_k - o_k)
    input logic [SPAN_W-1:0] span_i,  // MID_SPAN times the middle lanes
    input logic [WSPAN_W-1:0] wspan_i,  // the same, weighted
    input logic [LOOP_W-1:0] aid_i,  // aid increment, AID_LAG blocks old
    input logic ramp_zero_i,  // ramp of the next cycle is zero
    input logic ramp_newest_i,  // ramp of the next cycle reads freq_q
    output logic [P-1:0][PRE_W-1:0] eps_o,  // lane errors
    output logic [LOOP_W-1:0] psi_o,  // block-start phase of the block
    output logic [RAMP_COPIES-1:0][LOOP_W-1:0] freq_copy_o,  // f(b-1) in the loop cycle of b
    output logic [RAMP_COPIES-1:0][LOOP_W-1:0] step_o,  // integral step of the block
    output logic [RAMP_COPIES-1:0][LOOP_W-1:0] aid_o,  // aid increment of the block
    output logic [CORR_W-1:0] delta_o,  // ramp correction of the block
    output logic [PHASE_W-1:0] freq_q_o,  // integer part of the latest frequency
    output logic [RAMP_COPIES-1:0][LOOP_W-1:0] ramp_freq_o  // frequency for the lane ramp
);

  `include "svl_assert.svh"

  localparam int TRI = P * (P - 1) / 2;  // sum of lane indices
  localparam int HALF_TURN = 1 << (QW - 1);

  // Unsigned a < b as a prefix tree of less and equal flags, most significant
  // group first, so the compare is a few gate levels rather than a carry chain.
  function automatic logic less_than(logic [QW-1:0] a, logic [QW-1:0] b);
    logic [QW-1:0] less;
    logic [QW-1:0] equal;
    less  = ~a & b;
    equal = ~(a ^ b);
    for (int span = 1; span < QW; span *= 2) begin
      for (int i = 0; i + span < QW; i += 2 * span) begin
        less[i]  = less[i+span] | (equal[i+span] & less[i]);
        equal[i] = equal[i+span] & equal[i];
      end
    end
    return less[0];
  endfunction

  // INPUT REGISTERS
  /* verilator lint_off UNUSEDSIGNAL */
  cpr_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [P-1:0][QW-1:0] low_q;
  logic [P-1:0] middle_q;
  logic signed [SUM_W-1:0] sum_q;
  logic [SPAN_W-1:0] span_q;
  logic [LOOP_W-1:0] aid_q;

  always_ff @(posedge clk_i) begin
    low_q <= low_i;
    middle_q <= middle_i;
    sum_q <= sum_i;
    span_q <= span_i;
    aid_q <= aid_i;
  end

  // The integral shift is split into its two directions ahead of the loop,
  // and the block sum and span enter already scaled by Kp. Each slice of the
  // integral step has its own copy of the shift, so no register drives the
  // whole shifter.
  localparam int STEP_SLICES = 4;
  localparam int SLICE_W = LOOP_W / STEP_SLICES;

  localparam int LEFT_MAX = SUM_FRAC_W - CORR_FRAC_W - LOG_P;
  localparam int LEFT_W = (LEFT_MAX > 0) ? $clog2(LEFT_MAX + 1) : 1;
  localparam int KI_SHIFT_MAX = (1 << $bits(tag_i.ki_shift)) - 1;
  localparam int RIGHT_W = $clog2(KI_SHIFT_MAX + LOG_P - (SUM_FRAC_W - CORR_FRAC_W) + 1);

  (* keep *) logic [STEP_SLICES-1:0][RIGHT_W-1:0] step_right_q;
  (* keep *) logic [STEP_SLICES-1:0][LEFT_W-1:0] step_left_q;
  (* keep *) logic [STEP_SLICES-1:0] step_l2_q;
  logic [LOOP_W-1:0] sum_up_q;
  logic [LOOP_W-1:0] span_up_q;
  logic signed [DSUM_W-1:0] wsum_up_q;
  logic signed [DSUM_W-1:0] wspan_up_q;

  always_ff @(posedge clk_i) begin
    int up;
    up = FRAC_W - int'(tag_i.kp_shift);
    sum_up_q   <= LOOP_W'($signed(sum_i)) << up;
    span_up_q  <= LOOP_W'(span_i) << up;
    wsum_up_q  <= DSUM_W'($signed(wsum_i)) <<< (SUM_FRAC_W - int'(tag_i.kp_shift));
    wspan_up_q <= DSUM_W'(wspan_i) <<< (SUM_FRAC_W - int'(tag_i.kp_shift));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag <= '0;
      step_right_q <= '0;
      step_left_q <= '0;
      step_l2_q <= '0;
    end else begin
      int shift;
      shift = int'(tag_i.ki_shift) + LOG_P - (SUM_FRAC_W - CORR_FRAC_W);
      tag <= tag_i;
      for (int c = 0; c < STEP_SLICES; c++) begin
        step_right_q[c] <= (shift > 0) ? RIGHT_W'(shift) : '0;
        step_left_q[c]  <= (shift < 0) ? LEFT_W'(-shift) : '0;
        step_l2_q[c]    <= tag_i.l2;
      end
    end
  end

  // STATE
  logic [LOOP_W-1:0] psi_q;  // block-start phase of the next block
  localparam int FREQ_W = LOOP_W + 2;  // stored frequency, beyond the limit by one step at most
  logic signed [FREQ_W-1:0] freq_q;
  logic signed [FREQ_W-1:0] freq_hist_q;
  logic signed [DSUM_W-1:0] dsum_q;  // integral sum of the latest block
  logic signed [DSUM_W-1:0] dsum_hist_q;
  logic signed [CORR_W-1:0] delta_q;  // ramp correction for the next block

  // A restart clears the state in the cycle before its first block reaches the
  // loop, so no restart select sits in the loop cycle.
  logic [LOOP_W-1:0] psi_cur;
  logic [LOOP_W-1:0] freq_prev;
  logic signed [DSUM_W-1:0] dsum_prev;
  logic signed [DSUM_W-1:0] dsum_prev2;
  logic signed [CORR_W-1:0] delta_cur;
  logic [QW-1:0] threshold;

  assign psi_cur = psi_q;
  assign freq_prev = LOOP_W'(freq_q);
  assign dsum_prev = dsum_q;
  assign dsum_prev2 = dsum_hist_q;
  assign delta_cur = delta_q;
  assign threshold = psi_cur[FRAC_W+:QW];

  // COMPARE AND COUNT
  // Each lane adds 2^14 when it lies below p, less MID_SPAN when it is a
  // middle-ring lane below p and plus MID_SPAN when it lies below p'. The
  // phase takes the plain counts, and the integral sum takes the weighted lane
  // terms reduced to a carry-save pair.
  localparam int LANE_W = QW + 2;  // one lane term, below 2^15 + MID_SPAN
  localparam int COUNT_SUM_W = LANE_W + LOG_P;
  localparam int WEIGHT_SUM_W = LANE_W + 2 * LOG_P;

  localparam int COUNT_W = LOG_P + 1;

  logic [COUNT_W-1:0] below_count;  // lanes below p
  logic [COUNT_W-1:0] middle_count;  // middle-ring lanes below p
  logic [COUNT_W-1:0] alt_count;  // middle-ring lanes below p'
  logic [P-1:0][COUNT_SUM_W-1:0] lane_term;
  logic [P-1:0][WEIGHT_SUM_W-1:0] lane_weighted;
  logic [COUNT_SUM_W-1:0] count_sum;  // sum of the lane terms, L
  logic [COUNT_SUM_W-1:0] count_carry;
  logic [WEIGHT_SUM_W-1:0] weight_sum;  // sum of (P-1-k) times the lane terms
  logic [WEIGHT_SUM_W-1:0] weight_carry;
  logic [SPAN_W-1:0] span_half;  // the span term of the lanes above the far point

  always_comb begin
    below_count  = '0;
    middle_count = '0;
    alt_count    = '0;
    for (int k = 0; k < P; k++) begin
      logic below;
      logic below_alt;
      below = less_than(low_q[k], threshold);
      below_alt = middle_q[k] && less_than(low_q[k], threshold ^ QW'(HALF_TURN));

      // The weighted term is chosen among constants, so no product follows the compares.
      case ({
        middle_q[k], below, below_alt
      })
        3'b010, 3'b111: begin
          lane_term[k] = COUNT_SUM_W'(1 << QW);
          lane_weighted[k] = WEIGHT_SUM_W'((1 << QW) * (P - 1 - k));
        end
        3'b110: begin
          lane_term[k] = COUNT_SUM_W'((1 << QW) - MID_SPAN);
          lane_weighted[k] = WEIGHT_SUM_W'(((1 << QW) - MID_SPAN) * (P - 1 - k));
        end
        3'b101: begin
          lane_term[k] = COUNT_SUM_W'(MID_SPAN);
          lane_weighted[k] = WEIGHT_SUM_W'(MID_SPAN * (P - 1 - k));
        end
        default: begin
          lane_term[k] = '0;
          lane_weighted[k] = '0;
        end
      endcase

      below_count = below_count + COUNT_W'(below);
      middle_count = middle_count + COUNT_W'(middle_q[k] && below);
      alt_count = alt_count + COUNT_W'(below_alt);
    end
    span_half = threshold[QW-1] ? '0 : span_q;
  end

  svl_cpr_csa #(
      .N(P),
      .W(COUNT_SUM_W)
  ) u_count (
      .operand_i(lane_term),
      .sum_o    (count_sum),
      .carry_o  (count_carry)
  );

  svl_cpr_csa #(
      .N(P),
      .W(WEIGHT_SUM_W)
  ) u_weight (
      .operand_i(lane_weighted),
      .sum_o    (weight_sum),
      .carry_o  (weight_carry)
  );

  // INTEGRAL STEP
  // The limit drops a step or aid increment that would move a frequency
  // already outside [-2^37, 2^37) further out. The test reads only the top
  // bits of the stored frequency, so it stays off the adders.
  logic [LOOP_W-1:0] freq_step;  // gated, as the block uses it
  logic [LOOP_W-1:0] aid_step;
  logic signed [FREQ_W-1:0] freq_new;
  logic above;
  logic below;

  always_comb begin
    logic [LOOP_W-1:0] shifted_step;
    for (int c = 0; c < STEP_SLICES; c++) begin
      logic signed [DSUM_W-1:0] newest;
      logic [LOOP_W-1:0] shifted;
      newest = step_l2_q[c] ? dsum_prev2 : dsum_prev;
      shifted = LOOP_W'((newest <<< step_left_q[c]) >>> step_right_q[c]);
      shifted_step[c*SLICE_W+:SLICE_W] = shifted[c*SLICE_W+:SLICE_W];
    end
    above = !freq_q[FREQ_W-1] && |freq_q[FREQ_W-2:FREQ_LIMIT_LOG];
    below = freq_q[FREQ_W-1] && !(&freq_q[FREQ_W-2:FREQ_LIMIT_LOG]);
    freq_step = (above && !shifted_step[LOOP_W-1]) || (below && shifted_step[LOOP_W-1]) ? '0 : shifted_step;
    aid_step = (above && !aid_q[LOOP_W-1]) || (below && aid_q[LOOP_W-1]) ? '0 : aid_q;
    freq_new = freq_q + FREQ_W'($signed(freq_step)) + FREQ_W'($signed(aid_step));
  end

  // NEXT BLOCK-START PHASE
  // psi + Kp*S8 + P*f with S8 = A - P*p + L - 2H*n*(1 - p[13]) - TRI*delta/256,
  // kept as separate terms so that only the counts arrive late in the adder.
  // P and MID_SPAN enter as one shifted operand per set bit, and a subtracted
  // term as its complement, with the ones collected in a constant. Every
  // shift amount is registered for the block a cycle ahead.
  localparam int HIGH_LOG = $clog2(P + 1) - 1;
  localparam int REST = P - (1 << HIGH_LOG);
  localparam int REST_LOG = (REST > 0) ? $clog2(REST) : 0;
  localparam int SPAN_BITS = $countones(MID_SPAN);
  localparam int TRI_W = $clog2(TRI + 1);
  localparam int TRI_BITS = $countones(TRI);
  localparam int NEGATED = 2 + SPAN_BITS + TRI_BITS + ((REST > 0) ? 1 : 0);
  localparam int DSUM_NEGATED = 5 + TRI_BITS + ((REST > 0) ? 1 : 0);

  logic [5:0] shift_high_q;
  logic [5:0] shift_rest_q;
  logic [5:0] shift_count_q;
  logic [TRI_W-1:0][5:0] shift_delta_q;  // only the set bits of TRI are read
  logic [TRI_W-1:0][5:0] shift_tri_q;  // integral sum
  logic [QW-1:0][5:0] shift_span_q;  // only the set bits of MID_SPAN are read
  logic [5:0] shift_weight_q;  // integral sum

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_high_q  <= 6'(FRAC_W + HIGH_LOG);
      shift_rest_q  <= 6'(FRAC_W + REST_LOG);
      shift_count_q <= 6'(FRAC_W + QW);
      for (int i = 0; i < TRI_W; i++) begin
        shift_delta_q[i] <= 6'(FRAC_W - CORR_FRAC_W + i);
        shift_tri_q[i]   <= 6'(SUM_FRAC_W + i);
      end
      for (int i = 0; i < QW; i++) shift_span_q[i] <= 6'(FRAC_W + i);
      shift_weight_q <= 6'(SUM_FRAC_W);
    end else begin
      shift_high_q  <= 6'(FRAC_W + HIGH_LOG) - 6'(tag_i.kp_shift);
      shift_rest_q  <= 6'(FRAC_W + REST_LOG) - 6'(tag_i.kp_shift);
      shift_count_q <= 6'(FRAC_W + QW) - 6'(tag_i.kp_shift);
      for (int i = 0; i < TRI_W; i++) begin
        shift_delta_q[i] <= 6'(FRAC_W - CORR_FRAC_W + i) - 6'(tag_i.kp_shift);
        shift_tri_q[i]   <= 6'(SUM_FRAC_W + i) - 6'(tag_i.kp_shift);
      end
      for (int i = 0; i < QW; i++) shift_span_q[i] <= 6'(FRAC_W + i) - 6'(tag_i.kp_shift);
      shift_weight_q <= 6'(SUM_FRAC_W) - 6'(tag_i.kp_shift);
    end
  end

  logic [LOOP_W-1:0] psi_new;

  always_comb begin
    logic [LOOP_W-1:0] threshold_high;
    logic [LOOP_W-1:0] threshold_rest;
    logic [LOOP_W-1:0] freq_prev_rest;
    logic [LOOP_W-1:0] freq_step_rest;
    logic [LOOP_W-1:0] aid_rest;
    logic [LOOP_W-1:0] span_terms;  // alt and middle counts times MID_SPAN, bit by bit
    logic [LOOP_W-1:0] delta_terms;  // TRI times the ramp correction, negated
    threshold_high = ~(LOOP_W'(threshold) << shift_high_q);
    threshold_rest = (REST > 0) ? ~(LOOP_W'(threshold) << shift_rest_q) : '0;
    freq_prev_rest = (REST > 0) ? freq_prev << REST_LOG : '0;
    freq_step_rest = (REST > 0) ? freq_step << REST_LOG : '0;
    aid_rest = (REST > 0) ? aid_step << REST_LOG : '0;
    span_terms = '0;
    for (int i = 0; i < QW; i++) begin
      if (MID_SPAN[i]) begin
        span_terms = span_terms + (LOOP_W'(alt_count) << shift_span_q[i]) +
            ~(LOOP_W'(middle_count) << shift_span_q[i]);
      end
    end
    delta_terms = '0;
    for (int i = 0; i < TRI_W; i++) begin
      if (TRI[i]) delta_terms = delta_terms + ~(LOOP_W'(delta_cur) << shift_delta_q[i]);
    end
    psi_new = psi_cur
        + sum_up_q
        + threshold_high
        + threshold_rest
        + (LOOP_W'(below_count) << shift_count_q)
        + span_terms
        + ~(threshold[QW-1] ? '0 : span_up_q)
        + delta_terms
        + (freq_prev << HIGH_LOG)
        + freq_prev_rest
        + (freq_step << HIGH_LOG)
        + freq_step_rest
        + (aid_step << HIGH_LOG)
        + aid_rest
        + LOOP_W'(NEGATED);
  end

  // INTEGRAL SUM
  // The weighted sum T enters scaled by Kp term by term, so the whole update is
  // one carry-save sum, written in the same form as the phase.
  logic signed [DSUM_W-1:0] dsum_new;

  always_comb begin
    logic [DSUM_W-1:0] threshold_rest;
    logic [DSUM_W-1:0] delta_terms;
    logic [DSUM_W-1:0] threshold_terms;  // TRI times the threshold, scaled by Kp
    threshold_rest = (REST > 0) ? ~(DSUM_W'(threshold) << (SUM_FRAC_W + REST_LOG)) : '0;
    delta_terms = '0;
    threshold_terms = '0;
    for (int i = 0; i < TRI_W; i++) begin
      if (TRI[i]) begin
        delta_terms = delta_terms + ~(DSUM_W'(delta_cur) << (CORR_FRAC_W + i));
        threshold_terms = threshold_terms + (DSUM_W'(threshold) << shift_tri_q[i]);
      end
    end
    dsum_new = (DSUM_W'(sum_q) <<< SUM_FRAC_W)
        + ~(DSUM_W'(threshold) << (SUM_FRAC_W + HIGH_LOG))
        + threshold_rest
        + ~(DSUM_W'(span_half) << SUM_FRAC_W)
        + (DSUM_W'(count_sum) << SUM_FRAC_W)
        + (DSUM_W'(count_carry) << SUM_FRAC_W)
        + delta_terms
        + ~wsum_up_q
        + threshold_terms
        + ~(DSUM_W'(weight_sum) << shift_weight_q)
        + ~(DSUM_W'(weight_carry) << shift_weight_q)
        + (threshold[QW-1] ? '0 : wspan_up_q)
        + DSUM_W'(DSUM_NEGATED);
  end

  // STATE UPDATE
  // step_q is freq_q - freq_hist_q, kept as a register so that the ramp
  // correction f(b) - f(b-2) takes one add after the integral step.
  logic signed [FREQ_W-1:0] step_q;
  logic signed [FREQ_W-1:0] step_new;
  logic signed [FREQ_W:0] freq_diff;

  assign step_new  = FREQ_W'($signed(freq_step)) + FREQ_W'($signed(aid_step));
  assign freq_diff = (FREQ_W + 1)'(step_q) + (FREQ_W + 1)'($signed(freq_step)) + (FREQ_W + 1)'($signed(aid_step));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      freq_hist_q <= '0;
      step_q <= '0;
      dsum_q <= '0;
      dsum_hist_q <= '0;
      delta_q <= '0;
    end else if (tag_i.side.valid && tag_i.first) begin
      freq_q <= '0;
      freq_hist_q <= '0;
      step_q <= '0;
      dsum_q <= '0;
      dsum_hist_q <= '0;
      delta_q <= '0;
    end else if (tag.side.valid) begin
      freq_hist_q <= freq_q;
      dsum_hist_q <= dsum_prev;
      if (tag.dpll_en) begin
        freq_q  <= freq_new;
        step_q  <= step_new;
        dsum_q  <= dsum_new;
        delta_q <= CORR_W'(freq_diff >>> (FRAC_W - CORR_FRAC_W));
      end else begin
        freq_q  <= '0;
        step_q  <= -freq_q;
        dsum_q  <= '0;
        delta_q <= CORR_W'((-(FREQ_W + 1)'(freq_hist_q)) >>> (FRAC_W - CORR_FRAC_W));
      end
    end
  end

  // BLOCK-START PHASE
  // The lane errors take their threshold from a copy of their own, so psi_q
  // drives the compares alone.
  (* keep *) logic [QW-1:0] eps_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psi_q <= '0;
      eps_threshold_q <= '0;
    end else if (tag_i.side.valid && tag_i.first) begin
      psi_q <= '0;
      eps_threshold_q <= '0;
    end else if (tag.side.valid) begin
      psi_q <= tag.dpll_en ? psi_new : '0;
      eps_threshold_q <= tag.dpll_en ? psi_new[FRAC_W+:QW] : '0;
    end
  end

  // The status keeps its own copy, because a restart clears freq_q in the
  // same cycle as the last block before it may update it.
  logic [PHASE_W-1:0] stat_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_freq_q <= '0;
    end else if (tag.side.valid) begin
      stat_freq_q <= tag.dpll_en ? PHASE_W'(freq_new >>> FRAC_W) : '0;
    end
  end

  assign freq_q_o = stat_freq_q;

  // RAMP FREQUENCY
  // The ramp reads freq_q or freq_hist_q as they will be in the next cycle, so
  // the choice is registered here rather than made on the wide ramp fan-out.
  logic [LOOP_W-1:0] freq_next;
  logic [LOOP_W-1:0] freq_hist_next;
  logic [LOOP_W-1:0] ramp_freq_d;

  always_comb begin
    freq_next = LOOP_W'(freq_q);
    freq_hist_next = LOOP_W'(freq_hist_q);
    if (tag_i.side.valid && tag_i.first) begin
      freq_next = '0;
      freq_hist_next = '0;
    end else if (tag.side.valid) begin
      freq_next = tag.dpll_en ? LOOP_W'(freq_new) : '0;
      freq_hist_next = freq_prev;
    end
  end

  assign ramp_freq_d = ramp_zero_i ? '0 : ramp_newest_i ? freq_next : freq_hist_next;

  // One copy per group of lanes keeps the fan-out of the ramp products low.
  // The lane base takes (m+1) * f(b-1) from the frequency copies, formed in
  // the loop cycle, and adds the newest step and aid as shifted operands.
  for (genvar c = 0; c < RAMP_COPIES; c++) begin : g_ramp
    (* keep *) logic [LOOP_W-1:0] ramp_freq_q;
    (* keep *) logic [LOOP_W-1:0] freq_copy_q;
    (* keep *) logic [LOOP_W-1:0] step_copy_q;
    (* keep *) logic [LOOP_W-1:0] aid_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ramp_freq_q <= '0;
        freq_copy_q <= '0;
      end else begin
        ramp_freq_q <= ramp_freq_d;
        freq_copy_q <= freq_next;
      end
    end

    always_ff @(posedge clk_i) begin
      step_copy_q <= freq_step;
      aid_copy_q  <= aid_step;
    end

    assign ramp_freq_o[c] = ramp_freq_q;
    assign freq_copy_o[c] = freq_copy_q;
    assign step_o[c] = step_copy_q;
    assign aid_o[c] = aid_copy_q;
  end

  // LANE ERRORS
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      logic [QW-1:0] diff;
      diff = low_q[k] - eps_threshold_q;
      if (!middle_q[k]) eps_o[k] <= PRE_W'($signed(diff ^ QW'(HALF_TURN)));
      else if (!diff[QW-1]) eps_o[k] <= PRE_W'(diff) - PRE_W'(MID_OFFSET);
      else eps_o[k] <= PRE_W'(diff) - PRE_W'(MID_OFFSET + MID_SPAN);
    end
    psi_o   <= psi_cur;
    delta_o <= delta_cur;
  end

  `SVL_ASSERT(a_eps_threshold, eps_threshold_q == threshold, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_lane_split, REST == 0 || (REST & (REST - 1)) == 0)
  `SVL_ASSERT_INIT(a_step_slices, LOOP_W % STEP_SLICES == 0)
  `SVL_ASSERT(a_state_holds_on_idle, !tag.side.valid |=> $stable(psi_q) && $stable(freq_q), clk_i,
              rst_ni)
  // lane data are not reset, so unknowns must never reach the loop state
  `SVL_ASSERT(a_state_known, tag.side.valid |=> !$isunknown({psi_q, freq_q, dsum_q, delta_q}),
              clk_i, rst_ni)

endmodule
