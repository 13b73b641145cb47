// Parallel second-order DPLL of one polarization, proportional loop in compare-and-count form.
module svl_cpr_dpll
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter int P = 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cpr_tag_t    [   TAGS-1:0]              tag_i,     // tag of each pipeline register
    input  logic        [      P-1:0][PHASE_W-1:0] phi_i,     // register ST_PHI
    input  logic        [      P-1:0][PHASE_W-1:0] vv_i,      // register ST_VV
    input  logic        [      P-1:0]              middle_i,  // register ST_VV
    output logic        [      P-1:0][PHASE_W-1:0] phase_o,   // total phase + 32, ST_PHASE
    output trig_split_t [      P-1:0]              trig_o,    // table values of phase_o
    output logic signed [PHASE_W-1:0]              freq_o,
    output logic                                   lock_o,
    output logic                                   nolock_o   // a DPLL clear is due
);

  `include "svl_assert.svh"

  localparam int LOG_P = $clog2(P);
  localparam int SUM_W = QW + LOG_P + 2;  // signed lane offset sum
  localparam int WSUM_W = QW + 2 * LOG_P + 1;  // signed weighted lane offset sum
  localparam int COUNT_W = LOG_P + 1;
  localparam int WCOUNT_W = 2 * LOG_P;
  localparam int SPAN_W = COUNT_W + QW;
  localparam int WSPAN_W = WCOUNT_W + QW;
  localparam int S8_W = CORR_W + 2 * LOG_P + 2;  // corrected error sum, 8 fraction bits
  localparam int PRE_W = QW + LOG_P + 1;  // error prefix
  localparam int PRE8_W = S8_W;

  function automatic int triangle(int m);
    return m * (m + 1) / 2;
  endfunction

  localparam int GROUPS = (P + COPY_LANES - 1) / COPY_LANES;
  localparam int PSI_FRAC_W = loop_frac_w(P);
  localparam int PSI_W = PHASE_W + PSI_FRAC_W;

  // LOOP OUTPUTS
  logic [LOOP_W-1:0] aid_next;  // aid increment for the next loop cycle
  logic [PHASE_W-1:0] freq;  // integer part of the latest frequency
  logic [P-1:0][PRE_W-1:0] eps_q;
  logic [GROUPS-1:0][PSI_W-1:0] block_psi_q;
  logic [P-1:0][PSI_W-1:0] ramp_sum_q;
  logic [P-1:0][PSI_W-1:0] ramp_carry_q;
  logic [GROUPS-1:0][CORR_W-1:0] block_delta_q;

  // RAMP
  // The lane low bits are formed two cycles ahead of the loop, so the ramp
  // uses the frequency of three blocks earlier. Which register holds it
  // depends on whether one of the two blocks in between is an idle. The loop
  // makes that choice a cycle ahead and registers the ramp frequency. The
  // lane ramp k*f enters as one shifted copy of f per set bit of k.
  logic [GROUPS-1:0][LOOP_W-1:0] ramp_freq;
  logic [P-1:0][QW-1:0] low_q;
  logic [P-1:0] middle_ramp_q;
  logic ramp_zero;  // for the block at ST_PHI in the next cycle
  logic ramp_newest;

  assign ramp_zero   = tag_i[ST_PHI-1].age < 4'(RAMP_LAG);
  assign ramp_newest = tag_i[ST_RAMP-1].side.valid && tag_i[ST_SUMS-1].side.valid;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      logic [LOOP_W-1:0] lane;
      lane = {phi_i[k], FRAC_W'(0)};
      for (int i = 0; i < LOG_P; i++) begin
        if (k[i]) lane = lane - (ramp_freq[k/COPY_LANES] << i);
      end
      low_q[k] <= QW'(lane >> FRAC_W);
    end
    middle_ramp_q <= middle_i;
  end

  // LANE OFFSET SUMS
  // A middle-ring lane is measured from the nearer of its two points, so it
  // enters the sums with its own offset and is counted for the span term.
  logic signed [SUM_W-1:0] offset_sum;
  logic signed [WSUM_W-1:0] offset_wsum;
  logic [COUNT_W-1:0] middle_count;
  logic [WCOUNT_W-1:0] middle_wcount;
  logic [SPAN_W-1:0] span;
  logic [WSPAN_W-1:0] wspan;

  always_comb begin
    offset_sum = '0;
    offset_wsum = '0;
    middle_count = '0;
    middle_wcount = '0;
    for (int k = 0; k < P; k++) begin
      logic signed [SUM_W-1:0] lane;
      lane = SUM_W'(low_q[k]) - SUM_W'(middle_ramp_q[k] ? MID_OFFSET : 1 << (QW - 1));
      offset_sum = offset_sum + lane;
      offset_wsum = offset_wsum + WSUM_W'(P - 1 - k) * WSUM_W'(lane);
      middle_count = middle_count + COUNT_W'(middle_ramp_q[k]);
      middle_wcount = middle_wcount + (middle_ramp_q[k] ? WCOUNT_W'(P - 1 - k) : '0);
    end
    span  = SPAN_W'(middle_count) * SPAN_W'(MID_SPAN);
    wspan = WSPAN_W'(middle_wcount) * WSPAN_W'(MID_SPAN);
  end

  // PROPORTIONAL LOOP
  svl_cpr_loop #(
      .P(P)
  ) u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_i        (tag_i[ST_RAMP]),
      .low_i        (low_q),
      .middle_i     (middle_ramp_q),
      .sum_i        (offset_sum),
      .wsum_i       (offset_wsum),
      .span_i       (span),
      .wspan_i      (wspan),
      .aid_i        (aid_next),
      .eps_o        (eps_q),
      .psi_o        (block_psi_q),
      .ramp_sum_o   (ramp_sum_q),
      .ramp_carry_o (ramp_carry_q),
      .delta_o      (block_delta_q),
      .ramp_zero_i  (ramp_zero),
      .ramp_newest_i(ramp_newest),
      .freq_q_o     (freq),
      .ramp_freq_o  (ramp_freq)
  );

  assign freq_o = freq;

  // FREQUENCY AID
  svl_cpr_aid #(
      .P(P)
  ) u_aid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tag_i   (tag_i),
      .eps_i   (eps_q),
      .aid_o   (aid_next),
      .lock_o  (lock_o),
      .nolock_o(nolock_o)
  );

  // ERROR PREFIX
  logic [P-1:0][PRE_W-1:0] prefix;

  svl_cpr_prefix #(
      .N     (P),
      .WIDTH (PRE_W),
      .STAGES(ST_DPLL - ST_EPS - 1)
  ) u_prefix (
      .clk_i  (clk_i),
      .value_i(eps_q),
      .sum_o  (prefix)
  );

  // V&V PHASE
  logic [P-1:0][PHASE_W-1:0] vv_late;  // register ST_EPS

  svl_pipe #(
      .WIDTH(P * PHASE_W),
      .DEPTH(ST_EPS - ST_VV)
  ) u_vv_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (vv_i),
      .q_o   (vv_late)
  );

  // LANE BASE
  // The lane ramp m * u(b) arrives as a carry-save pair from the loop cycle
  // and is closed here in a stage of its own. The base, psi + m*u less the
  // ramp correction times Kp, is then formed at the full loop width beside
  // the prefix and kept to FRAC_W fraction bits. That is exact, because the
  // prefix term added later has no bits below 2^-15.
  logic [P-1:0][PSI_W-1:0] ramp_q;
  logic signed [P-1:0][PRE8_W-1:0] tri_first_q;
  (* keep *) logic [GROUPS-1:0][PSI_W-1:0] psi_first_q;
  logic [P-1:0][PHASE_W-1:0] vv_first_q;
  logic [P-1:0][LOOP_W-1:0] base_q;
  logic [P-1:0][LOOP_W-1:0] base_late;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < P; m++) begin
      ramp_q[m] <= ramp_sum_q[m] + ramp_carry_q[m];
      tri_first_q[m] <= PRE8_W'(triangle(m)) * PRE8_W'($signed(block_delta_q[m/COPY_LANES]));
    end
    psi_first_q <= block_psi_q;
    vv_first_q  <= vv_late;
  end

  // Kp and the enable reach each group of lanes from a copy of their own.
  // A copy holds 15 - kp_shift, so each lane shifts by a four-bit amount
  // after a fixed shift.
  (* keep *) logic [GROUPS-1:0][3:0] base_up_q;
  (* keep *) logic [GROUPS-1:0] base_en_q;
  (* keep *) logic [GROUPS-1:0][3:0] lane_up_q;
  (* keep *) logic [GROUPS-1:0] lane_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_up_q <= '0;
      base_en_q <= '0;
      lane_up_q <= '0;
      lane_en_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        base_up_q[g] <= ~tag_i[ST_EPS].kp_shift;
        base_en_q[g] <= tag_i[ST_EPS].dpll_en;
        lane_up_q[g] <= ~tag_i[ST_DPLL-2].kp_shift;
        lane_en_q[g] <= tag_i[ST_DPLL-2].dpll_en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < P; m++) begin
      logic [PSI_W-1:0] bias;  // V&V phase plus the table rounding
      logic [PSI_W-1:0] base;
      bias = {vv_first_q[m] + PHASE_W'(TABLE_BIAS), PSI_FRAC_W'(0)};
      base = psi_first_q[m/COPY_LANES] + ramp_q[m] -
          ((PSI_W'($signed(tri_first_q[m])) << (PSI_FRAC_W - CORR_FRAC_W - 15)) <<
           base_up_q[m/COPY_LANES]) + bias;
      if (base_en_q[m/COPY_LANES]) base_q[m] <= LOOP_W'(base >> (PSI_FRAC_W - FRAC_W));
      else base_q[m] <= {vv_first_q[m] + PHASE_W'(TABLE_BIAS), FRAC_W'(0)};
    end
  end

  svl_pipe #(
      .WIDTH(P * LOOP_W),
      .DEPTH(ST_DPLL - 1 - (ST_EPS + 2))
  ) u_base_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (base_q),
      .q_o   (base_late)
  );

  // LANE PHASE
  // The lane phase carries the V&V phase and the table rounding already, so
  // it is the total phase that the rotation reads. Its table values are
  // registered here, because the phase register alone would drive the table
  // and the products of every lane in one cycle.
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < P; m++) begin
      logic [LOOP_W-1:0] lane;
      lane = base_late[m];
      if (lane_en_q[m/COPY_LANES]) begin
        lane = lane + ((LOOP_W'($signed(prefix[m])) << (FRAC_W - 15)) << lane_up_q[m/COPY_LANES]);
      end
      phase_o[m] <= PHASE_W'(lane >> FRAC_W);
      trig_o[m]  <= trig_split(lane[LOOP_W-1-:TABLE_INDEX_W]);
    end
  end

  `SVL_ASSERT_INIT(a_loop_stages, ST_PHI == ST_VV && ST_RAMP == ST_PHI + 1)
  `SVL_ASSERT_INIT(a_sum_stages, ST_SUMS == ST_RAMP + 1 && ST_EPS == ST_SUMS + 1)
  `SVL_ASSERT_INIT(a_phase_stage, ST_PHASE == ST_DPLL && ST_AID < ST_DPLL)
  `SVL_ASSERT(
      a_ramp_source,
      tag_i[ST_PHI].side.valid && tag_i[ST_PHI].age >= 4'(RAMP_LAG) |-> tag_i[ST_RAMP].side.valid || tag_i[ST_SUMS].side.valid,
      clk_i, rst_ni)

endmodule
