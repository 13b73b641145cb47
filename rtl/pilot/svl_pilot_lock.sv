// Pilot stage two and lock tracking for one polarization.
module svl_pilot_lock
  import svl_pkg::*;
#(
    parameter int P = 32,
    localparam int SLOTS = (P + PILOT_MIN - 1) / PILOT_MIN,
    localparam int POS_W = $clog2(PILOT_MAX + 1),
    localparam int OFF_W = $clog2(PILOT_MAX),
    localparam int LANE_W = $clog2(P),
    localparam int REACH = (PILOT_MAX + P - 1) / P,  // blocks a slip can reach back
    localparam int SEQ_W = $clog2((PILOT_MAX + P - 1) / P + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PILOT_MAX-1:0][SLOTS-1:0][1:0] quad_i,  // received quadrant per offset and slot
    input logic [PILOT_MAX-1:0][SLOTS-1:0] present_i,  // a pilot in that slot
    input logic [POS_W-1:0] pos_i,
    input logic [POS_W-1:0] spacing_i,
    input logic [3:0] lock_len_i,
    input logic [5:0] err_limit_i,
    input logic valid_i,
    input logic restart_i,
    input logic found_i,
    input logic [OFF_W-1:0] found_off_i,
    output logic lock_o,
    output logic [1:0] rot_o,
    output logic [OFF_W-1:0] off_o,
    output logic [POS_W-1:0] first_lane_o,  // lane of the first pilot in this block
    output logic [8:0] prbs_o,  // PRBS bits of the latest pilot, bit 0 oldest
    output logic [15:0] err_count_o,
    output logic [15:0] slip_count_o,
    output logic change_o,  // slip changed the rotation inside this block
    output logic [LANE_W-1:0] change_lane_o,
    output logic [1:0] change_rot_o,  // rotation below change_lane_o
    output logic slip_o,  // slip reaching back into earlier blocks
    output logic [SEQ_W-1:0] slip_back_o,  // blocks back, 1 to REACH
    output logic [LANE_W-1:0] slip_lane_o,
    output logic [1:0] slip_rot_o
);

  `include "svl_assert.svh"

  localparam int FILL = 5;
  localparam int CHECKS_MIN = 6;
  localparam int IDX_W = POS_W + 2;

  typedef enum logic [1:0] {
    ST_SEARCH = 2'd0,
    ST_VERIFY = 2'd1,
    ST_LOCK   = 2'd2
  } state_e;

  state_e state_d, state_q;
  logic [OFF_W-1:0] off_d, off_q;
  logic [FILL-1:0][1:0] quad_hist_d, quad_hist_q;
  logic [2:0] fill_d, fill_q;
  logic [3:0] alive_d, alive_q;
  logic [3:0] checks_d, checks_q;
  logic [1:0] rot_d, rot_q;
  logic [8:0] prbs_d, prbs_q;
  logic [5:0] window_count_d, window_count_q;
  logic [6:0] window_errors_d, window_errors_q;
  logic [15:0] err_count_d, err_count_q;
  logic [15:0] slip_count_d, slip_count_q;
  logic [POS_W-1:0] first_lane_d, first_lane_q;
  logic [SEQ_W-1:0] seq_q;

  // PENDING SLIP
  logic pend_d, pend_q;
  logic [1:0] pend_rot_d, pend_rot_q;
  logic [SEQ_W-1:0] pend_seq_d, pend_seq_q;
  logic [LANE_W-1:0] pend_lane_d, pend_lane_q;

  // SLIPS OF THE BLOCK
  logic change_d, change_q;
  logic [LANE_W-1:0] change_lane_d, change_lane_q;
  logic [1:0] change_rot_d, change_rot_q;
  logic slip_d, slip_q;
  logic [SEQ_W-1:0] slip_back_d, slip_back_q;
  logic [LANE_W-1:0] slip_lane_d, slip_lane_q;
  logic [1:0] slip_rot_d, slip_rot_q;

  function automatic logic bit0(logic [1:0] quad);
    return quad[1] ^ quad[0];
  endfunction

  // COUNTERS
  function automatic logic [15:0] add_saturated(logic [15:0] count, logic [1:0] amount);
    logic [16:0] sum;
    sum = {1'b0, count} + 17'(amount);
    return sum[16] ? '1 : sum[15:0];
  endfunction

  logic [3:0][15:0] err_next;
  logic [3:0][15:0] slip_next;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      err_next[i]  = add_saturated(err_count_q, 2'(i));
      slip_next[i] = add_saturated(slip_count_q, 2'(i));
    end
  end

  // STATE MACHINE
  always_comb begin
    logic [ IDX_W-1:0] first_lane;
    logic [LANE_W-1:0] lane;
    logic [       1:0] quad;
    logic [       3:0] checks_min;
    logic [       1:0] errors;
    logic [       1:0] slips;
    logic [       1:0] expected;
    logic [       1:0] pilot_rot;
    logic [ SEQ_W-1:0] back;
    logic [       1:0] u0;
    logic [       1:0] u1;
    logic [       1:0] u2;
    logic [       1:0] u3;
    logic [       1:0] u4;
    logic              u5_b1;
    logic              expect0;
    logic              expect1;
    logic              hit;
    logic              checked;

    lane = '0;
    quad = '0;
    u0 = '0;
    u1 = '0;
    u2 = '0;
    u3 = '0;
    u4 = '0;
    u5_b1 = 1'b0;
    expect0 = 1'b0;
    expect1 = 1'b0;
    hit = 1'b0;
    checked = 1'b0;
    state_d = state_q;
    off_d = off_q;
    quad_hist_d = quad_hist_q;
    fill_d = fill_q;
    alive_d = alive_q;
    checks_d = checks_q;
    rot_d = rot_q;
    prbs_d = prbs_q;
    window_count_d = window_count_q;
    window_errors_d = window_errors_q;
    err_count_d = err_count_q;
    slip_count_d = slip_count_q;
    pend_d = pend_q;
    pend_rot_d = pend_rot_q;
    pend_seq_d = pend_seq_q;
    pend_lane_d = pend_lane_q;
    change_d = 1'b0;
    change_lane_d = '0;
    change_rot_d = '0;
    slip_d = 1'b0;
    slip_back_d = '0;
    slip_lane_d = '0;
    slip_rot_d = '0;
    expected = '0;
    pilot_rot = '0;
    back = '0;
    errors = '0;
    slips = '0;
    checks_min = (lock_len_i > 4'(CHECKS_MIN)) ? lock_len_i : 4'(CHECKS_MIN);

    if (restart_i) begin
      state_d = ST_SEARCH;
      off_d = '0;
      err_count_d = '0;
      slip_count_d = '0;
      pend_d = 1'b0;
    end else if (valid_i && state_q == ST_SEARCH && found_i) begin
      state_d = ST_VERIFY;
      off_d = found_off_i;
      fill_d = '0;
      alive_d = '1;
      checks_d = '0;
    end

    first_lane = IDX_W'(off_d) - IDX_W'(pos_i);
    if (IDX_W'(off_d) < IDX_W'(pos_i)) begin
      first_lane = first_lane + IDX_W'(spacing_i);
    end
    first_lane_d = POS_W'(first_lane);

    if (valid_i) begin
      for (int j = 0; j < SLOTS; j++) begin
        lane = LANE_W'(first_lane + IDX_W'(j) * IDX_W'(spacing_i));
        quad = quad_i[off_d][j];
        if (present_i[off_d][j]) begin
          unique case (state_d)
            ST_VERIFY: begin
              checked = fill_d == 3'(FILL);
              if (!checked) begin
                fill_d = fill_d + 1'b1;
              end else begin
                for (int r = 0; r < 4; r++) begin
                  u0 = quad - 2'(r);
                  u2 = quad_hist_d[1] - 2'(r);
                  u4 = quad_hist_d[3] - 2'(r);
                  u5_b1 = 1'((quad_hist_d[4] - 2'(r)) >> 1);
                  if (bit0(u0) != (bit0(u2) ^ u5_b1) || u0[1] != (u2[1] ^ bit0(u4))) begin
                    alive_d[r] = 1'b0;
                  end
                end
                checks_d = (checks_d == '1) ? checks_d : checks_d + 1'b1;
              end
              quad_hist_d = {quad_hist_d[FILL-2:0], quad};
              if (checked) begin
                if (alive_d == '0) begin
                  state_d = ST_SEARCH;
                end else if (checks_d >= checks_min && alive_d != '0
                             && (alive_d & (alive_d - 1'b1)) == '0) begin
                  state_d = ST_LOCK;
                  rot_d   = '0;
                  for (int r = 0; r < 4; r++) begin
                    if (alive_d[r]) begin
                      rot_d = 2'(r);
                    end
                  end
                  u0 = quad_hist_d[0] - rot_d;
                  u1 = quad_hist_d[1] - rot_d;
                  u2 = quad_hist_d[2] - rot_d;
                  u3 = quad_hist_d[3] - rot_d;
                  u4 = quad_hist_d[4] - rot_d;
                  prbs_d = {
                    u0[1], bit0(u0), u1[1], bit0(u1), u2[1], bit0(u2), u3[1], bit0(u3), u4[1]
                  };
                  window_count_d = '0;
                  window_errors_d = '0;
                  pend_d = 1'b0;
                  // The all-zero state is a fixed point of the PRBS and would hold lock on
                  // a constant input, so it is rejected.
                  if (prbs_d == '0) begin
                    state_d = ST_SEARCH;
                  end
                end else if (checks_d == '1) begin
                  state_d = ST_SEARCH;
                end
              end
            end
            ST_LOCK: begin
              expect0 = prbs_d[5] ^ prbs_d[0];
              expect1 = prbs_d[6] ^ prbs_d[1];
              prbs_d = {expect1, expect0, prbs_d[8:2]};
              expected = {expect1, expect0 ^ expect1};
              pilot_rot = quad - expected;
              hit = 1'b0;
              if (pilot_rot == rot_d) begin
                pend_d = 1'b0;
              end else if (pend_d && pilot_rot == pend_rot_d) begin
                // Slip confirmed: the rotation changes from the pending pilot on.
                slips  = slips + 1'b1;
                pend_d = 1'b0;
                back   = seq_q - pend_seq_d;
                if (back == '0) begin
                  change_d = 1'b1;
                  change_lane_d = pend_lane_d;
                  change_rot_d = rot_d;
                end else if (back > SEQ_W'(REACH)) begin
                  // Pilots on the grid are never more than REACH blocks apart. The clamp only
                  // keeps the rewrite inside the records when the pilot input is off the grid.
                  slip_d = 1'b1;
                  slip_back_d = SEQ_W'(REACH);
                  slip_lane_d = '0;
                  slip_rot_d = pilot_rot;
                end else begin
                  slip_d = 1'b1;
                  slip_back_d = back;
                  slip_lane_d = pend_lane_d;
                  slip_rot_d = pilot_rot;
                end
                rot_d = pilot_rot;
              end else begin
                hit = 1'b1;
                pend_d = 1'b1;
                pend_rot_d = pilot_rot;
                pend_seq_d = seq_q;
                pend_lane_d = lane;
              end
              errors = errors + 2'(hit);
              window_errors_d = window_errors_d + 7'(hit);
              if (window_errors_d > 7'(err_limit_i)) begin
                state_d = ST_SEARCH;
              end else if (window_count_d == '1) begin
                window_count_d  = '0;
                window_errors_d = '0;
              end else begin
                window_count_d = window_count_d + 1'b1;
              end
            end
            default: ;
          endcase
        end
      end
    end

    if (state_d != ST_LOCK) begin
      pend_d = 1'b0;
    end

    // The counts of the block arrive late, so they only select a sum prepared in parallel.
    if (!restart_i) begin
      err_count_d  = err_next[errors];
      slip_count_d = slip_next[slips];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_SEARCH;
      off_q <= '0;
      fill_q <= '0;
      alive_q <= '0;
      checks_q <= '0;
      rot_q <= '0;
      window_count_q <= '0;
      window_errors_q <= '0;
      err_count_q <= '0;
      slip_count_q <= '0;
      first_lane_q <= '0;
      pend_q <= 1'b0;
      pend_rot_q <= '0;
      pend_seq_q <= '0;
      pend_lane_q <= '0;
      change_q <= 1'b0;
      change_lane_q <= '0;
      change_rot_q <= '0;
      slip_q <= 1'b0;
      slip_back_q <= '0;
      slip_lane_q <= '0;
      slip_rot_q <= '0;
    end else if (valid_i || restart_i) begin
      state_q <= state_d;
      off_q <= off_d;
      fill_q <= fill_d;
      alive_q <= alive_d;
      checks_q <= checks_d;
      rot_q <= rot_d;
      window_count_q <= window_count_d;
      window_errors_q <= window_errors_d;
      err_count_q <= err_count_d;
      slip_count_q <= slip_count_d;
      first_lane_q <= first_lane_d;
      pend_q <= pend_d;
      pend_rot_q <= pend_rot_d;
      pend_seq_q <= pend_seq_d;
      pend_lane_q <= pend_lane_d;
      change_q <= change_d;
      change_lane_q <= change_lane_d;
      change_rot_q <= change_rot_d;
      slip_q <= slip_d;
      slip_back_q <= slip_back_d;
      slip_lane_q <= slip_lane_d;
      slip_rot_q <= slip_rot_d;
    end
  end

  // BLOCK COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (valid_i) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // History and PRBS state are hidden by fill and state, so they need no reset.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      quad_hist_q <= quad_hist_d;
      prbs_q <= prbs_d;
    end
  end

  assign lock_o = state_q == ST_LOCK;
  assign rot_o = rot_q;
  assign off_o = off_q;
  assign first_lane_o = first_lane_q;
  assign prbs_o = prbs_q;
  assign err_count_o = err_count_q;
  assign slip_count_o = slip_count_q;
  assign change_o = change_q;
  assign change_lane_o = change_lane_q;
  assign change_rot_o = change_rot_q;
  assign slip_o = slip_q;
  assign slip_back_o = slip_back_q;
  assign slip_lane_o = slip_lane_q;
  assign slip_rot_o = slip_rot_q;

  `SVL_ASSERT(a_state_known, state_q inside {ST_SEARCH, ST_VERIFY, ST_LOCK}, clk_i, rst_ni)
  `SVL_ASSERT(a_off_in_grid, state_q == ST_SEARCH || POS_W'(off_q) < spacing_i || restart_i, clk_i,
              rst_ni)
  `SVL_ASSERT(a_lock_one_rotation, state_q != ST_VERIFY || fill_q < 3'(FILL) || alive_q != '0,
              clk_i, rst_ni)
  `SVL_ASSERT(a_fill_bound, fill_q <= 3'(FILL), clk_i, rst_ni)
  `SVL_ASSERT(a_prbs_nonzero, state_q != ST_LOCK || prbs_q != '0, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_reach, REACH >= 1 && REACH < (1 << SEQ_W))
  `SVL_ASSERT(a_pend_in_lock, !pend_q || state_q == ST_LOCK, clk_i, rst_ni)
  `SVL_ASSERT(a_pend_new_rotation, !pend_q || pend_rot_q != rot_q, clk_i, rst_ni)
  `SVL_ASSERT(a_slip_reach, !slip_q || (slip_back_q != '0 && slip_back_q <= SEQ_W'(REACH)), clk_i,
              rst_ni)

endmodule
