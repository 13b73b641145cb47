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
    localparam int GROUPS = (P + COPY_LANES - 1) / COPY_LANES,
    localparam int PSI_FRAC_W = loop_frac_w(P),
    localparam int PSI_W = PHASE_W + PSI_FRAC_W  // loop phase, modulo 2*pi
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
    output logic [GROUPS-1:0][PSI_W-1:0] psi_o,  // block-start phase of the block
    output logic [P-1:0][PSI_W-1:0] ramp_sum_o,  // m * u(b), carry-save pair
    output logic [P-1:0][PSI_W-1:0] ramp_carry_o,
    output logic [GROUPS-1:0][CORR_W-1:0] delta_o,  // ramp correction of the block
    output logic [PHASE_W-1:0] freq_q_o,  // integer part of the latest frequency
    output logic [GROUPS-1:0][LOOP_W-1:0] ramp_freq_o  // frequency for the lane ramp
);

  `include "svl_assert.svh"

  localparam int TRI = P * (P - 1) / 2;  // sum of lane indices
  localparam int HALF_TURN = 1 << (QW - 1);
  localparam int LIMIT_LOG = PSI_FRAC_W + QW - 1;  // frequency limit 1/(8T)
  localparam logic [FREQ_W-1:0] LIMIT = FREQ_W'(1) << LIMIT_LOG;
  localparam int AID_UP = PSI_FRAC_W - FRAC_W;
  localparam int DSUM_LOG = 46;  // the integral sum stays below 2^46 in magnitude
  localparam int ALIGN_W = $clog2(KI_SHIFT_MAX + 1);
  localparam int COPIES = GROUPS + 1;  // one per lane group and one for the block sums
  localparam int BLOCK = GROUPS;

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
  (* keep *) logic [COPIES-1:0][LOOP_W-1:0] aid_q;

  always_ff @(posedge clk_i) begin
    low_q <= low_i;
    middle_q <= middle_i;
    sum_q <= sum_i;
    span_q <= span_i;
    for (int c = 0; c < COPIES; c++) aid_q[c] <= aid_i;
  end

  // The block sum and span enter already scaled by Kp, and the alignment of
  // the integral sum is one left shift by 31 - ki_shift.
  // Each slice of each half of the pair has its own copy of the shift, so no
  // register drives a whole shifter.
  localparam int SLICES = 4;
  localparam int SLICE_W = (FREQ_W + SLICES - 1) / SLICES;

  (* keep *) logic [COPIES-1:0][1:0][SLICES-1:0][ALIGN_W-1:0] align_q;
  logic [PSI_W-1:0] sum_up_q;
  logic [PSI_W-1:0] span_up_q;
  logic signed [FREQ_W-1:0] wsum_up_q;
  logic signed [FREQ_W-1:0] wspan_up_q;

  always_ff @(posedge clk_i) begin
    int up;
    up = PSI_FRAC_W - int'(tag_i.kp_shift);
    sum_up_q   <= PSI_W'($signed(sum_i)) << up;
    span_up_q  <= PSI_W'(span_i) << up;
    wsum_up_q  <= FREQ_W'($signed(wsum_i)) <<< (SUM_FRAC_W - int'(tag_i.kp_shift));
    wspan_up_q <= FREQ_W'(wspan_i) <<< (SUM_FRAC_W - int'(tag_i.kp_shift));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag <= '0;
      align_q <= '0;
    end else begin
      tag <= tag_i;
      for (int c = 0; c < COPIES; c++) begin
        for (int s = 0; s < SLICES; s++) begin
          align_q[c][0][s] <= ALIGN_W'(KI_SHIFT_MAX - int'(tag_i.ki_shift));
          align_q[c][1][s] <= ALIGN_W'(KI_SHIFT_MAX - int'(tag_i.ki_shift));
        end
      end
    end
  end

  // STATE
  // The frequency and the integral sum pair that the next block takes have
  // one copy per lane group for the ramp and one for the block sums. The pair
  // is chosen by l as it is registered, from the newest sum or the one before.
  logic [PSI_W-1:0] psi_q;  // block-start phase of the next block
  (* keep *) logic signed [COPIES-1:0][FREQ_W-1:0] freq_q;
  logic signed [FREQ_W-1:0] freq_hist_q;
  logic [FREQ_W-1:0] dsum_q;  // integral sum of the latest block, sum half
  logic [FREQ_W-1:0] dcarry_q;  // and carry half
  logic [FREQ_W-1:0] dsum_hist_q;
  logic [FREQ_W-1:0] dcarry_hist_q;
  (* keep *) logic [COPIES-1:0][FREQ_W-1:0] taken_sum_q;  // D(b-l) for the next block
  (* keep *) logic [COPIES-1:0][FREQ_W-1:0] taken_carry_q;
  logic signed [CORR_W-1:0] delta_q;  // ramp correction for the next block
  logic [QW-1:0] threshold;

  assign threshold = psi_q[PSI_FRAC_W+:QW];

  // BLOCK FREQUENCY
  // u(b) stays four operands: the clamped stored frequency, both halves of
  // the aligned integral sum and the aid increment.
  logic [COPIES-1:0][FREQ_W-1:0] freq_clamped;
  logic [COPIES-1:0][FREQ_W-1:0] step_sum;
  logic [COPIES-1:0][FREQ_W-1:0] step_carry;
  logic [COPIES-1:0][FREQ_W-1:0] aid_up;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      logic above;
      logic below;
      above = !freq_q[c][FREQ_W-1] && |freq_q[c][FREQ_W-2:LIMIT_LOG];
      below = freq_q[c][FREQ_W-1] && !(&freq_q[c][FREQ_W-2:LIMIT_LOG]);
      freq_clamped[c] = above ? LIMIT : below ? -LIMIT : freq_q[c];
      for (int s = 0; s < SLICES; s++) begin
        logic [FREQ_W-1:0] shifted_sum;
        logic [FREQ_W-1:0] shifted_carry;
        shifted_sum   = taken_sum_q[c] << align_q[c][0][s];
        shifted_carry = taken_carry_q[c] << align_q[c][1][s];
        for (int i = s * SLICE_W; i < (s + 1) * SLICE_W && i < FREQ_W; i++) begin
          step_sum[c][i]   = shifted_sum[i];
          step_carry[c][i] = shifted_carry[i];
        end
      end
      aid_up[c] = FREQ_W'($signed(aid_q[c])) << AID_UP;
    end
  end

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

  // SHIFT AMOUNTS
  // P and MID_SPAN enter as one shifted operand per set bit, and a subtracted
  // term as its complement, with the ones collected in a constant.
  localparam int HIGH_LOG = $clog2(P + 1) - 1;
  localparam int REST = P - (1 << HIGH_LOG);
  localparam int REST_LOG = (REST > 0) ? $clog2(REST) : 0;
  localparam int SPAN_BITS = $countones(MID_SPAN);
  localparam int TRI_W = $clog2(TRI + 1);
  localparam int TRI_BITS = $countones(TRI);
  localparam int NEGATED = 2 + SPAN_BITS + TRI_BITS + ((REST > 0) ? 1 : 0);
  localparam int DSUM_NEGATED = 5 + TRI_BITS + ((REST > 0) ? 1 : 0);

  // Every Kp shift is a fixed shift followed by 15 - kp_shift, a four-bit
  // amount. The counts, the phase terms and the integral sum read separate
  // copies of it.
  localparam int KP_MAX = 15;

  (* keep *)logic [3:0] up_count_q;
  (* keep *)logic [3:0] up_phase_q;
  (* keep *)logic [3:0] up_dsum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_count_q <= '0;
      up_phase_q <= '0;
      up_dsum_q  <= '0;
    end else begin
      up_count_q <= ~tag_i.kp_shift;
      up_phase_q <= ~tag_i.kp_shift;
      up_dsum_q  <= ~tag_i.kp_shift;
    end
  end

  function automatic logic [PSI_W-1:0] phase_up(logic [PSI_W-1:0] value, int fixed, logic [3:0] up);
    return (value << (fixed - KP_MAX)) << up;
  endfunction

  // NEXT BLOCK-START PHASE
  // psi + Kp*S8 + P*u with S8 = A - P*p + L - 2H*n*(1 - p[13]) - TRI*delta/256,
  // kept as separate terms so that only the counts arrive late in the adder.
  logic [PSI_W-1:0] psi_new;

  always_comb begin
    logic [PSI_W-1:0] threshold_high;
    logic [PSI_W-1:0] threshold_rest;
    logic [PSI_W-1:0] span_terms;  // alt and middle counts times MID_SPAN, bit by bit
    logic [PSI_W-1:0] delta_terms;  // TRI times the ramp correction, negated
    logic [PSI_W-1:0] freq_terms;  // P times the four operands of u(b)
    threshold_high = ~phase_up(PSI_W'(threshold), PSI_FRAC_W + HIGH_LOG, up_phase_q);
    threshold_rest = (REST > 0) ? ~phase_up(PSI_W'(threshold), PSI_FRAC_W + REST_LOG, up_phase_q) :
        '0;
    span_terms = '0;
    for (int i = 0; i < QW; i++) begin
      if (MID_SPAN[i]) begin
        span_terms = span_terms + phase_up(PSI_W'(alt_count), PSI_FRAC_W + i, up_count_q)
            + ~phase_up(PSI_W'(middle_count), PSI_FRAC_W + i, up_count_q);
      end
    end
    delta_terms = '0;
    for (int i = 0; i < TRI_W; i++) begin
      if (TRI[i]) begin
        delta_terms =
            delta_terms + ~phase_up(PSI_W'(delta_q), PSI_FRAC_W - CORR_FRAC_W + i, up_phase_q);
      end
    end
    freq_terms = (PSI_W'(freq_clamped[BLOCK]) << HIGH_LOG) + (PSI_W'(step_sum[BLOCK]) << HIGH_LOG) +
        (PSI_W'(step_carry[BLOCK]) << HIGH_LOG) + (PSI_W'(aid_up[BLOCK]) << HIGH_LOG);
    if (REST > 0) begin
      freq_terms = freq_terms + (PSI_W'(freq_clamped[BLOCK]) << REST_LOG) +
          (PSI_W'(step_sum[BLOCK]) << REST_LOG) + (PSI_W'(step_carry[BLOCK]) << REST_LOG) +
          (PSI_W'(aid_up[BLOCK]) << REST_LOG);
    end
    psi_new = psi_q + sum_up_q + threshold_high + threshold_rest +
        phase_up(PSI_W'(below_count), PSI_FRAC_W + QW, up_count_q) + span_terms + ~(
        threshold[QW-1] ? '0 : span_up_q) + delta_terms + freq_terms + PSI_W'(NEGATED);
  end

  // INTEGRAL SUM
  // Every term of D(b) goes to one carry-save tree, and the pair is
  // registered as it leaves the tree. The weighted sum T enters scaled by Kp
  // term by term.
  localparam int DSUM_TERMS = 11 + 2 * TRI_BITS;

  logic [DSUM_TERMS-1:0][FREQ_W-1:0] dsum_term;
  logic [FREQ_W-1:0] dsum_new;
  logic [FREQ_W-1:0] dcarry_new;

  always_comb begin
    int n;
    dsum_term = '0;
    dsum_term[0] = FREQ_W'(sum_q) <<< SUM_FRAC_W;
    dsum_term[1] = ~(FREQ_W'(threshold) << (SUM_FRAC_W + HIGH_LOG));
    dsum_term[2] = (REST > 0) ? ~(FREQ_W'(threshold) << (SUM_FRAC_W + REST_LOG)) : '0;
    dsum_term[3] = ~(FREQ_W'(span_half) << SUM_FRAC_W);
    dsum_term[4] = FREQ_W'(count_sum) << SUM_FRAC_W;
    dsum_term[5] = FREQ_W'(count_carry) << SUM_FRAC_W;
    dsum_term[6] = ~wsum_up_q;
    dsum_term[7] = ~((FREQ_W'(weight_sum) << (SUM_FRAC_W - KP_MAX)) << up_dsum_q);
    dsum_term[8] = ~((FREQ_W'(weight_carry) << (SUM_FRAC_W - KP_MAX)) << up_dsum_q);
    dsum_term[9] = threshold[QW-1] ? '0 : wspan_up_q;
    dsum_term[10] = FREQ_W'(DSUM_NEGATED);
    n = 11;
    for (int i = 0; i < TRI_W; i++) begin
      if (TRI[i]) begin
        dsum_term[n] = ~(FREQ_W'(delta_q) << (CORR_FRAC_W + i));
        dsum_term[n+1] = (FREQ_W'(threshold) << (SUM_FRAC_W + i - KP_MAX)) << up_dsum_q;
        n = n + 2;
      end
    end
  end

  svl_cpr_csa #(
      .N(DSUM_TERMS),
      .W(FREQ_W)
  ) u_dsum (
      .operand_i(dsum_term),
      .sum_o    (dsum_new),
      .carry_o  (dcarry_new)
  );

  // FREQUENCY UPDATE
  // f(b), the ramp correction of the next block f(b) - f(b-2) and the status
  // take u(b) as operands and close it each with one add.
  logic signed [FREQ_W-1:0] freq_new;
  logic signed [FREQ_W-1:0] freq_diff;

  assign freq_new = freq_clamped[BLOCK] + step_sum[BLOCK] + step_carry[BLOCK] + aid_up[BLOCK];
  assign freq_diff = freq_clamped[BLOCK] + step_sum[BLOCK] + step_carry[BLOCK] + aid_up[BLOCK] +
      ~freq_hist_q + FREQ_W'(1);

  // STATE UPDATE
  // A restart clears the state in the cycle before its first block reaches the
  // loop, so no restart select sits in the loop cycle.
  logic restart;

  assign restart = tag_i.side.valid && tag_i.first;

  logic [FREQ_W-1:0] dsum_next;
  logic [FREQ_W-1:0] dcarry_next;
  logic [FREQ_W-1:0] dsum_hist_next;
  logic [FREQ_W-1:0] dcarry_hist_next;

  always_comb begin
    dsum_next = dsum_q;
    dcarry_next = dcarry_q;
    dsum_hist_next = dsum_hist_q;
    dcarry_hist_next = dcarry_hist_q;
    if (restart) begin
      dsum_next = '0;
      dcarry_next = '0;
      dsum_hist_next = '0;
      dcarry_hist_next = '0;
    end else if (tag.side.valid) begin
      dsum_next = tag.dpll_en ? dsum_new : '0;
      dcarry_next = tag.dpll_en ? dcarry_new : '0;
      dsum_hist_next = dsum_q;
      dcarry_hist_next = dcarry_q;
    end
  end

  // The block entering the loop registers chooses its pair now, idle or not,
  // so the choice is right whenever a valid block reaches the loop cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dsum_q <= '0;
      dcarry_q <= '0;
      dsum_hist_q <= '0;
      dcarry_hist_q <= '0;
      taken_sum_q <= '0;
      taken_carry_q <= '0;
    end else begin
      dsum_q <= dsum_next;
      dcarry_q <= dcarry_next;
      dsum_hist_q <= dsum_hist_next;
      dcarry_hist_q <= dcarry_hist_next;
      for (int c = 0; c < COPIES; c++) begin
        taken_sum_q[c]   <= tag_i.l2 ? dsum_hist_next : dsum_next;
        taken_carry_q[c] <= tag_i.l2 ? dcarry_hist_next : dcarry_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      freq_hist_q <= '0;
      delta_q <= '0;
    end else if (restart) begin
      freq_q <= '0;
      freq_hist_q <= '0;
      delta_q <= '0;
    end else if (tag.side.valid) begin
      freq_hist_q <= freq_q[BLOCK];
      for (int c = 0; c < COPIES; c++) freq_q[c] <= tag.dpll_en ? freq_new : '0;
      if (tag.dpll_en) delta_q <= CORR_W'(freq_diff >>> (PSI_FRAC_W - CORR_FRAC_W));
      else delta_q <= CORR_W'((-freq_hist_q) >>> (PSI_FRAC_W - CORR_FRAC_W));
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
    end else if (restart) begin
      psi_q <= '0;
      eps_threshold_q <= '0;
    end else if (tag.side.valid) begin
      psi_q <= tag.dpll_en ? psi_new : '0;
      eps_threshold_q <= tag.dpll_en ? psi_new[PSI_FRAC_W+:QW] : '0;
    end
  end

  // The status keeps its own copy, because a restart clears freq_q in the
  // same cycle as the last block before it may update it.
  logic [PHASE_W-1:0] stat_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_freq_q <= '0;
    end else if (tag.side.valid) begin
      stat_freq_q <= tag.dpll_en ? PHASE_W'(freq_new >>> PSI_FRAC_W) : '0;
    end
  end

  assign freq_q_o = stat_freq_q;

  // RAMP FREQUENCY
  // The ramp reads freq_q or freq_hist_q as they will be in the next cycle, so
  // the choice is registered here rather than made on the wide ramp fan-out.
  logic [FREQ_W-1:0] freq_next;
  logic [FREQ_W-1:0] freq_hist_next;
  logic [FREQ_W-1:0] ramp_freq_d;

  always_comb begin
    freq_next = freq_q[BLOCK];
    freq_hist_next = freq_hist_q;
    if (restart) begin
      freq_next = '0;
      freq_hist_next = '0;
    end else if (tag.side.valid) begin
      freq_next = tag.dpll_en ? freq_new : '0;
      freq_hist_next = freq_q[BLOCK];
    end
  end

  assign ramp_freq_d = ramp_zero_i ? '0 : ramp_newest_i ? freq_next : freq_hist_next;

  for (genvar g = 0; g < GROUPS; g++) begin : g_ramp_freq
    (* keep *) logic [LOOP_W-1:0] ramp_freq_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ramp_freq_q <= '0;
      else ramp_freq_q <= LOOP_W'(ramp_freq_d >> AID_UP);
    end

    assign ramp_freq_o[g] = ramp_freq_q;
  end

  // LANE RAMP
  // Each group reduces its four operands of u(b) to a pair, and every lane
  // sums one shifted copy of the pair per set bit of its index. The pair is
  // registered and closed by the next stage.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [3:0][PSI_W-1:0] operand;
    logic [PSI_W-1:0] freq_sum;
    logic [PSI_W-1:0] freq_carry;

    assign operand[0] = PSI_W'(freq_clamped[g]);
    assign operand[1] = PSI_W'(step_sum[g]);
    assign operand[2] = PSI_W'(step_carry[g]);
    assign operand[3] = PSI_W'(aid_up[g]);

    svl_cpr_csa #(
        .N(4),
        .W(PSI_W)
    ) u_freq (
        .operand_i(operand),
        .sum_o    (freq_sum),
        .carry_o  (freq_carry)
    );

    for (genvar j = 0; j < COPY_LANES && g * COPY_LANES + j < P; j++) begin : g_lane
      localparam int M = g * COPY_LANES + j;
      localparam int BITS = (M > 0) ? $countones(M) : 1;
      logic [2*BITS-1:0][PSI_W-1:0] ramp_term;
      logic [PSI_W-1:0] ramp_sum;
      logic [PSI_W-1:0] ramp_carry;

      always_comb begin
        int n;
        n = 0;
        ramp_term = '0;
        for (int i = 0; i < LOG_P; i++) begin
          if ((M >> i) % 2 == 1) begin
            ramp_term[n] = freq_sum << i;
            ramp_term[n+1] = freq_carry << i;
            n = n + 2;
          end
        end
      end

      svl_cpr_csa #(
          .N(2 * BITS),
          .W(PSI_W)
      ) u_ramp (
          .operand_i(ramp_term),
          .sum_o    (ramp_sum),
          .carry_o  (ramp_carry)
      );

      logic [PSI_W-1:0] ramp_sum_q;
      logic [PSI_W-1:0] ramp_carry_q;

      always_ff @(posedge clk_i) begin
        ramp_sum_q   <= ramp_sum;
        ramp_carry_q <= ramp_carry;
      end

      assign ramp_sum_o[M]   = ramp_sum_q;
      assign ramp_carry_o[M] = ramp_carry_q;
    end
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
    for (int g = 0; g < GROUPS; g++) begin
      psi_o[g]   <= psi_q;
      delta_o[g] <= delta_q;
    end
  end

  `SVL_ASSERT(a_eps_threshold, eps_threshold_q == threshold, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_lane_split, REST == 0 || (REST & (REST - 1)) == 0)
  `SVL_ASSERT_INIT(a_ki_range, (1 << $bits(tag_i.ki_shift)) - 1 == KI_SHIFT_MAX)
  `SVL_ASSERT_INIT(a_headroom, FREQ_W - 2 >= DSUM_LOG + KI_SHIFT_MAX && FREQ_W - 2 > LIMIT_LOG + 1)
  // A restart or DPLL clear presets the state in the cycle before its first
  // block reaches the loop, which can be an idle loop cycle.
  logic idle_hold;

  assign idle_hold = !tag.side.valid && !restart;

  `SVL_ASSERT(a_state_holds_on_idle, idle_hold |=> $stable(psi_q) && $stable(freq_q), clk_i, rst_ni)
  // lane data are not reset, so unknowns must never reach the loop state
  `SVL_ASSERT(a_state_known, tag.side.valid |=> !$isunknown({psi_q, freq_q, dsum_q, delta_q}),
              clk_i, rst_ni)

endmodule
