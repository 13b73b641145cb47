// Frequency aid of one polarization: lane-difference detector, two-rule gate, lock and no-lock count.
module svl_cpr_aid
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter  int P     = 32,
    localparam int LOG_P = $clog2(P),
    localparam int PRE_W = QW + LOG_P + 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cpr_tag_t [  TAGS-1:0]            tag_i,    // DPLL tags of this polarization
    input  logic     [     P-1:0][PRE_W-1:0] eps_i,    // lane errors, register ST_EPS
    output logic     [LOOP_W-1:0]            aid_o,    // a(c-AID_LAG) for the block at ST_RAMP
    output logic                             lock_o,
    output logic                             nolock_o  // one cycle, a DPLL clear is due
);

  `include "svl_assert.svh"

  localparam int SUM_W = QW + LOG_P + 1;  // block sum, |A| <= P * 2^13
  localparam int THRESH_W = 16 + LOG_P + 1;
  localparam int HIST = AID_LAG;
  localparam int REOPEN_SHIFT_MAX = 15;
  localparam int REOPEN_RUN_W = 12;
  localparam int SLOW_W = SUM_W + REOPEN_SHIFT_MAX + 1;  // |H| <= 2^k * (P * 2^13 + 1)
  localparam int AVG_CMP_W = AID_AVG_W + 2;
  localparam int SLOW_CMP_W = SLOW_W + 5;
  localparam longint SLOW_BOUND = (longint'(P) * 8192 + 1) << REOPEN_SHIFT_MAX;

  // LANE DIFFERENCES
  // Only the low QW bits of a difference are kept, which is the wrap to
  // [-pi/4, pi/4).
  logic [QW-1:0] last_q;  // lane P-1 of the previous block
  logic [P-1:0][QW-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    logic [QW-1:0] previous;
    previous = tag_i[ST_EPS].first ? '0 : last_q;
    diff_q[0] <= QW'(eps_i[0]) - previous;
    for (int k = 1; k < P; k++) begin
      diff_q[k] <= QW'(eps_i[k]) - QW'(eps_i[k-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (tag_i[ST_EPS].side.valid) begin
      last_q <= QW'(eps_i[P-1]);
    end
  end

  // BLOCK SUM
  logic [P-1:0][SUM_W-1:0] diff_wide;
  logic [SUM_W-1:0] tree_sum;
  logic [SUM_W-1:0] tree_carry;
  logic signed [SUM_W-1:0] sum_q;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      diff_wide[k] = SUM_W'($signed(diff_q[k]));
    end
  end

  svl_cpr_csa #(
      .N(P),
      .W(SUM_W)
  ) u_sum (
      .operand_i(diff_wide),
      .sum_o    (tree_sum),
      .carry_o  (tree_carry)
  );

  always_ff @(posedge clk_i) begin
    sum_q <= tree_sum + tree_carry;
  end

  // GATE
  // The gate reads only the aid fields of the block tag.
  /* verilator lint_off UNUSEDSIGNAL */
  cpr_tag_t tag;
  cpr_tag_t tag_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AID_AVG_W-1:0] average_q;
  logic signed [SLOW_W-1:0] slow_q;  // reopen average, zero while the gate is on
  logic gate_on_q;
  logic [AID_RUN_W-1:0] run_q;
  logic [REOPEN_RUN_W-1:0] up_q;
  logic [AID_IDLE_W-1:0] idle_q;
  logic hold_q;  // a DPLL clear is on its way, the no-lock count waits for it
  logic [HIST-1:0][LOOP_W-1:0] hist_q;  // aid increments, newest first

  assign tag = tag_i[ST_AID];
  assign tag_ahead = tag_i[ST_AID-1];

  // The limits and the preset flags are taken a cycle ahead from the tag of
  // the same block, so the gate cycle holds only the averages and their
  // compares.
  logic signed [AVG_CMP_W-1:0] close_limit_q;
  logic signed [SLOW_CMP_W-1:0] reopen_limit_q;
  logic reopen_on_q;
  logic [AID_RUN_W-1:0] close_count_q;
  logic [REOPEN_RUN_W-1:0] reopen_count_q;
  logic [3:0] reopen_shift_q;
  logic first_q;
  logic rearm_q;

  always_ff @(posedge clk_i) begin
    close_limit_q <= AVG_CMP_W'(THRESH_W'(tag_ahead.aid_thresh) * THRESH_W'(P));
    reopen_limit_q <= SLOW_CMP_W'(THRESH_W'(tag_ahead.reopen_thresh) * THRESH_W'(P)) <<
        tag_ahead.reopen_shift;
    reopen_on_q <= tag_ahead.reopen_thresh != '0;
    close_count_q <= (tag_ahead.aid_count == '0) ? AID_RUN_W'(1) : tag_ahead.aid_count;
    reopen_count_q <= (tag_ahead.reopen_count == '0) ? REOPEN_RUN_W'(1) : tag_ahead.reopen_count;
    reopen_shift_q <= tag_ahead.reopen_shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      rearm_q <= 1'b0;
    end else begin
      first_q <= tag_ahead.first;
      rearm_q <= tag_ahead.rearm;
    end
  end

  logic signed [AID_AVG_W-1:0] average_new;
  logic signed [SLOW_W-1:0] slow_new;
  logic gate_on_new;
  logic slow_keep;  // gate off before and after the block
  logic [AID_RUN_W-1:0] run_new;
  logic [REOPEN_RUN_W-1:0] up_new;
  logic [AID_IDLE_W-1:0] idle_new;
  logic fire;
  logic [LOOP_W-1:0] increment;

  always_comb begin
    logic arm;
    logic signed [AVG_CMP_W-1:0] twice;
    logic signed [SLOW_CMP_W-1:0] scaled;
    logic gate_on;
    logic [AID_RUN_W-1:0] run;
    logic [REOPEN_RUN_W-1:0] up;
    logic [AID_IDLE_W-1:0] idle;
    logic low;
    logic high;
    logic close;
    logic reopen;
    logic [AID_IDLE_W-1:0] idle_next;
    logic held;
    logic due;

    // Presets of a restart, a DPLL clear or a re-arm
    // A preset average takes the block sum alone. Both forms are added
    // beside each other, so the preset only selects between them.
    arm = first_q || (rearm_q && !gate_on_q);
    gate_on = arm || gate_on_q;
    run = arm ? '0 : run_q;
    up = arm ? '0 : up_q;
    idle = first_q ? '0 : idle_q;

    // Averages and their sides
    if (arm) begin
      average_new = AID_AVG_W'(sum_q);
      slow_new = SLOW_W'(sum_q);
    end else begin
      average_new = average_q + AID_AVG_W'(sum_q) - (average_q >>> AID_AVG_SHIFT);
      slow_new = slow_q + SLOW_W'(sum_q) - (slow_q >>> reopen_shift_q);
    end
    twice = AVG_CMP_W'(average_new) <<< 1;
    scaled = SLOW_CMP_W'(slow_new) <<< 4;
    low = (twice < close_limit_q) && (twice > -close_limit_q);
    high = reopen_on_q && (scaled >= reopen_limit_q || scaled <= -reopen_limit_q);

    // Close and reopen rules
    close = gate_on && low && (32'(run) + 1 >= 32'(close_count_q));
    reopen = !gate_on && high && (32'(up) + 1 >= 32'(reopen_count_q));
    gate_on_new = gate_on ? !close : reopen;
    slow_keep = !gate_on && !reopen;
    run_new = (gate_on && low && !close) ? run + 1'b1 : '0;
    up_new = (!gate_on && high && !reopen) ? up + 1'b1 : '0;

    // No-lock count
    idle_next = (idle == '1) ? idle : idle + 1'b1;
    held = hold_q && !first_q;
    due = !held && tag.nolock_blocks != 0 && idle_next == tag.nolock_blocks;
    idle_new = (held || !gate_on_new) ? '0 : idle_next;
    fire = due && gate_on_new;

    if (tag.aid_en && gate_on) begin
      increment = LOOP_W'($signed(sum_q)) << (FRAC_W - LOG_P - int'(tag.aid_shift));
    end else begin
      increment = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
      slow_q <= '0;
      gate_on_q <= 1'b1;
      run_q <= '0;
      up_q <= '0;
      idle_q <= '0;
      hold_q <= 1'b0;
      hist_q <= '0;
      lock_o <= 1'b0;
      nolock_o <= 1'b0;
    end else begin
      nolock_o <= 1'b0;
      if (tag.side.valid) begin
        average_q <= average_new;
        slow_q <= slow_keep ? slow_new : '0;
        gate_on_q <= gate_on_new;
        run_q <= run_new;
        up_q <= up_new;
        idle_q <= idle_new;
        hold_q <= fire || (hold_q && !first_q);
        hist_q <= {hist_q[HIST-2:0], increment};
        lock_o <= !gate_on_new;
        nolock_o <= fire;
      end
    end
  end

  // AID FOR THE LOOP
  // Block c at ST_RAMP takes a(c - AID_LAG). The blocks c-1 and older still
  // between the loop and the gate have no history entry yet, so the entry
  // sits as many places back as there are such blocks.
  int between;

  always_comb begin
    between = 0;
    for (int s = ST_SUMS; s <= ST_AID; s++) begin
      between += int'(tag_i[s].side.valid);
    end
    if (tag_i[ST_RAMP].age < 4'(AID_LAG)) aid_o = '0;
    else aid_o = hist_q[HIST-1-between];
  end

  `SVL_ASSERT_INIT(a_aid_stages, ST_AID - ST_SUMS + 2 == AID_LAG)
  `SVL_ASSERT_INIT(a_aid_shift, FRAC_W - LOG_P - 15 >= 0)
  // The reopen average stays within 2^15 * (P * 2^13 + 1) whatever the epochs
  // do to k, so its width never wraps.
  `SVL_ASSERT(a_slow_bound, 64'(slow_q) <= SLOW_BOUND && 64'(slow_q) >= -SLOW_BOUND, clk_i, rst_ni)
  `SVL_ASSERT(a_clear_waits, nolock_o |-> hold_q, clk_i, rst_ni)
  `SVL_ASSERT(a_lock_is_gate, lock_o == !gate_on_q, clk_i, rst_ni)
  `SVL_ASSERT(a_taken_ahead,
              first_q == tag.first && rearm_q == tag.rearm && reopen_shift_q == tag.reopen_shift,
              clk_i, rst_ni)
  `SVL_ASSERT(a_reopen_state_closed, gate_on_q |-> slow_q == '0 && up_q == '0, clk_i, rst_ni)
  `SVL_ASSERT(a_close_run_open, !gate_on_q |-> run_q == '0 && idle_q == '0, clk_i, rst_ni)

endmodule
