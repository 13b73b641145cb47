// Frequency aid of one polarization: lane-difference detector, gate, lock and no-lock count.
module svl_cpr_aid
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter  int P     = 32,
    localparam int LOG_P = $clog2(P),
    localparam int PRE_W = QW + LOG_P + 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cpr_tag_t [   TAGS-1:0]            tag_i,     // DPLL tags of this polarization
    input  logic     [      P-1:0][PRE_W-1:0] eps_i,     // lane errors, register ST_EPS
    output logic     [ LOOP_W-1:0]            aid_o,     // a(c-AID_LAG) for the block at ST_RAMP
    output logic                              lock_o,
    output logic                              nolock_o   // one cycle, a DPLL clear is due
);

  `include "svl_assert.svh"

  localparam int SUM_W = QW + LOG_P + 1;  // block sum, |A| <= P * 2^13
  localparam int THRESH_W = 16 + LOG_P + 1;
  localparam int HIST = AID_LAG;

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
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AID_AVG_W-1:0] average_q;
  logic gate_on_q;
  logic [AID_RUN_W-1:0] run_q;
  logic [AID_IDLE_W-1:0] idle_q;
  logic hold_q;  // a DPLL clear is on its way, the no-lock count waits for it
  logic [HIST-1:0][LOOP_W-1:0] hist_q;  // aid increments, newest first

  assign tag = tag_i[ST_AID];

  logic signed [AID_AVG_W-1:0] average_new;
  logic gate_on_new;
  logic [AID_RUN_W-1:0] run_new;
  logic [AID_IDLE_W-1:0] idle_new;
  logic fire;
  logic [LOOP_W-1:0] increment;

  always_comb begin
    logic signed [AID_AVG_W-1:0] average;
    logic [AID_AVG_W-1:0] magnitude;
    logic [THRESH_W-1:0] limit;
    logic gate_on;
    logic [AID_RUN_W-1:0] run;
    logic [AID_IDLE_W-1:0] idle;
    logic low;
    logic high;
    logic [AID_RUN_W:0] run_next;

    average = tag.first ? '0 : average_q;
    gate_on = tag.first ? 1'b1 : gate_on_q;
    run = tag.first ? '0 : run_q;
    idle = tag.first ? '0 : idle_q;

    average_new = average + AID_AVG_W'(sum_q) - (average >>> AID_AVG_SHIFT);
    magnitude = average_new[AID_AVG_W-1] ? AID_AVG_W'(-average_new) : AID_AVG_W'(average_new);
    limit = THRESH_W'(tag.aid_thresh) * THRESH_W'(P);
    low = ({magnitude, 1'b0} < (AID_AVG_W + 1)'(limit));
    high = (magnitude >= AID_AVG_W'(limit));

    if (gate_on) run_next = low ? run + 1'b1 : '0;
    else run_next = high ? run + 1'b1 : '0;
    if (run_next >= ((tag.aid_count == 0) ? (AID_RUN_W + 1)'(1) : (AID_RUN_W + 1)'(tag.aid_count))) begin
      gate_on_new = !gate_on;
      run_new = '0;
    end else begin
      gate_on_new = gate_on;
      run_new = AID_RUN_W'(run_next);
    end

    if (hold_q && !tag.first) idle_new = '0;
    else if (!gate_on_new) idle_new = '0;
    else if (idle == '1) idle_new = idle;
    else idle_new = idle + 1'b1;
    fire = !(hold_q && !tag.first) && tag.nolock_blocks != 0 && idle_new == tag.nolock_blocks;

    if (tag.aid_en && gate_on) begin
      increment = LOOP_W'($signed(sum_q)) << (FRAC_W - LOG_P - int'(tag.aid_shift));
    end else begin
      increment = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
      gate_on_q <= 1'b1;
      run_q <= '0;
      idle_q <= '0;
      hold_q <= 1'b0;
      hist_q <= '0;
      lock_o <= 1'b0;
      nolock_o <= 1'b0;
    end else begin
      nolock_o <= 1'b0;
      if (tag.side.valid) begin
        average_q <= average_new;
        gate_on_q <= gate_on_new;
        run_q <= run_new;
        idle_q <= idle_new;
        hold_q <= fire || (hold_q && !tag.first);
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
  `SVL_ASSERT(a_clear_waits, nolock_o |-> hold_q, clk_i, rst_ni)

endmodule
