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
  localparam int COUNT_W = $clog2(SLOTS + 1);  // pilots of one block

  typedef enum logic [1:0] {
    ST_SEARCH = 2'd0,
    ST_VERIFY = 2'd1,
    ST_LOCK   = 2'd2
  } state_e;

  state_e state_d, state_q;
  logic [OFF_W-1:0] off_d, off_q;
  logic [PILOT_MAX-1:0] off_hot_d, off_hot_q;  // off_q one-hot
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

  // PILOTS AT THE OFFSET
  // The offset moves only on entry to VERIFY, so the pilots and lanes are taken at the held and
  // at the found offset in parallel, and the late entry decision only picks one of them. The
  // held offset is also kept one-hot, because a decode of off_q in this path misses the clock.
  logic                         enter;
  logic [SLOTS-1:0][       1:0] quad_held;
  logic [SLOTS-1:0][       1:0] quad;
  logic [SLOTS-1:0]             present_held;
  logic [SLOTS-1:0]             present;
  logic [SLOTS-1:0][LANE_W-1:0] lane;
  logic [IDX_W-1:0]             first_held;
  logic [IDX_W-1:0]             first_found;
  logic [IDX_W-1:0]             first_restart;

  function automatic logic [IDX_W-1:0] lane_of(logic [OFF_W-1:0] offset, logic [POS_W-1:0] pos,
                                               logic [POS_W-1:0] spacing);
    logic [IDX_W-1:0] result;
    result = IDX_W'(offset) - IDX_W'(pos);
    if (IDX_W'(offset) < IDX_W'(pos)) begin
      result = result + IDX_W'(spacing);
    end
    return result;
  endfunction

  always_comb begin
    logic [IDX_W-1:0] first;
    enter = valid_i && !restart_i && state_q == ST_SEARCH && found_i;
    first_held = lane_of(off_q, pos_i, spacing_i);
    first_found = lane_of(found_off_i, pos_i, spacing_i);
    first_restart = lane_of('0, pos_i, spacing_i);
    first = enter ? first_found : first_held;
    for (int j = 0; j < SLOTS; j++) begin
      quad_held[j] = '0;
      present_held[j] = 1'b0;
      for (int o = 0; o < PILOT_MAX; o++) begin
        quad_held[j] = quad_held[j] | (quad_i[o][j] & {2{off_hot_q[o]}});
        present_held[j] = present_held[j] | (present_i[o][j] & off_hot_q[o]);
      end
      present_held[j] = valid_i && present_held[j];
      quad[j] = enter ? quad_i[found_off_i][j] : quad_held[j];
      present[j] = enter ? valid_i && present_i[found_off_i][j] : present_held[j];
      lane[j] = LANE_W'(first + IDX_W'(j) * IDX_W'(spacing_i));
    end
  end

  // PILOT TERMS
  // Every term the pilots need from their data is formed here for each way the block can go.
  // Checks and windows use the pilots at the held offset, because a block that enters VERIFY
  // only fills the history. The walk over the pilots below then steers small flags only.
  // The two new bits of the next window are the expected pilot bits (b0 in bit 7, b1 in bit 8).
  function automatic logic [8:0] next_window(logic [8:0] window);
    return {window[6] ^ window[1], window[5] ^ window[0], window[8:2]};
  endfunction

  function automatic logic [1:0] quad_of(logic [1:0] bits);
    return {bits[1], bits[1] ^ bits[0]};
  endfunction

  function automatic logic [8:0] load_window(logic [FILL-1:0][1:0] hist, logic [1:0] rotation);
    logic [FILL-1:0][1:0] u;
    for (int i = 0; i < FILL; i++) begin
      u[i] = hist[i] - rotation;
    end
    return {
      u[0][1], bit0(u[0]), u[1][1], bit0(u[1]), u[2][1], bit0(u[2]), u[3][1], bit0(u[3]), u[4][1]
    };
  endfunction

  logic [SLOTS-1:0][FILL-1:0][      1:0]      hist_after;  // history register after slot j
  logic [SLOTS-1:0][     3:0]                 fails;  // rotation r fails the check of slot j
  logic [SLOTS-1:0][     1:0]                 rot_held;  // pilot rotation in LOCK since block start
  logic [SLOTS-1:0][     8:0]                 window_held;  // window after slot j
  logic [SLOTS-1:0][     3:0][SLOTS-1:0][1:0] rot_entered;  // [entry slot][rotation][slot]
  logic [SLOTS-1:0][     3:0][SLOTS-1:0][8:0] window_entered;  // [entry slot][rotation][after slot]
  logic [SLOTS-1:0][     3:0]                 zero_entered;
  logic [  SLOTS:0]                           over_held;  // window_errors_q + k above the limit
  logic [  SLOTS:0]                           over_fresh;  // k above the limit
  logic [  SLOTS:0]                           wrap_held;  // window_count_q + k is the last of 64
  logic [  SLOTS:0][     5:0]                 count_plus;  // window_count_q + k
  logic [  SLOTS:0][     6:0]                 errors_plus;  // window_errors_q + k

  always_comb begin
    logic [FILL-1:0][1:0] hist;
    logic [FILL-1:0][1:0] hist_held;
    logic [8:0] window;
    logic [8:0] upcoming;
    logic [1:0] u0;
    logic [1:0] u2;
    logic [1:0] u4;
    logic u5_b1;

    hist = quad_hist_q;
    hist_held = quad_hist_q;
    rot_entered = '0;
    window_entered = '0;
    for (int j = 0; j < SLOTS; j++) begin
      for (int r = 0; r < 4; r++) begin
        u0 = quad_held[j] - 2'(r);
        u2 = hist_held[1] - 2'(r);
        u4 = hist_held[3] - 2'(r);
        u5_b1 = 1'((hist_held[4] - 2'(r)) >> 1);
        fails[j][r] = bit0(u0) != (bit0(u2) ^ u5_b1) || u0[1] != (u2[1] ^ bit0(u4));
      end
      if (present[j]) begin
        hist = {hist[FILL-2:0], quad[j]};
      end
      if (present_held[j]) begin
        hist_held = {hist_held[FILL-2:0], quad_held[j]};
      end
      hist_after[j] = hist;

      for (int r = 0; r < 4; r++) begin
        window = load_window(hist_held, 2'(r));
        zero_entered[j][r] = window == '0;
        window_entered[j][r][j] = window;
        for (int k = j + 1; k < SLOTS; k++) begin
          upcoming = next_window(window);
          rot_entered[j][r][k] = quad_held[k] - quad_of(upcoming[8:7]);
          if (present_held[k]) begin
            window = upcoming;
          end
          window_entered[j][r][k] = window;
        end
      end
    end

    window = prbs_q;
    for (int j = 0; j < SLOTS; j++) begin
      upcoming = next_window(window);
      rot_held[j] = quad_held[j] - quad_of(upcoming[8:7]);
      if (present_held[j]) begin
        window = upcoming;
      end
      window_held[j] = window;
    end

    for (int k = 0; k <= SLOTS; k++) begin
      over_held[k]   = window_errors_q + 7'(k) > 7'(err_limit_i);
      over_fresh[k]  = 7'(k) > 7'(err_limit_i);
      count_plus[k]  = window_count_q + 6'(k);
      errors_plus[k] = window_errors_q + 7'(k);
      wrap_held[k]   = count_plus[k] == '1;
    end
  end

  // STATE MACHINE
  always_comb begin
    logic [        3:0] checks_min;
    logic [        1:0] errors;
    logic [        1:0] slips;
    logic [        1:0] pilot_rot;
    logic [  SEQ_W-1:0] back;
    logic               hit;
    logic               checked;
    logic               over;
    logic               entered;  // LOCK entered in this block
    logic [COUNT_W-1:0] entry;  // pilot that entered LOCK
    logic [        1:0] entry_rot;
    logic               fresh;  // window restarted in this block
    logic [COUNT_W-1:0] hits;  // pilot errors since the window restarted or the block began
    logic [COUNT_W-1:0] steps;  // window count steps since then

    state_d = state_q;
    off_d = off_q;
    off_hot_d = off_hot_q;
    fill_d = fill_q;
    alive_d = alive_q;
    checks_d = checks_q;
    rot_d = rot_q;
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
    pilot_rot = '0;
    back = '0;
    hit = 1'b0;
    checked = 1'b0;
    over = 1'b0;
    errors = '0;
    slips = '0;
    entered = 1'b0;
    entry = '0;
    entry_rot = '0;
    fresh = 1'b0;
    hits = '0;
    steps = '0;
    checks_min = (lock_len_i > 4'(CHECKS_MIN)) ? lock_len_i : 4'(CHECKS_MIN);

    if (restart_i) begin
      state_d = ST_SEARCH;
      off_d = '0;
      off_hot_d = PILOT_MAX'(1);
      err_count_d = '0;
      slip_count_d = '0;
      pend_d = 1'b0;
    end else if (enter) begin
      state_d = ST_VERIFY;
      off_d = found_off_i;
      off_hot_d = PILOT_MAX'(1) << found_off_i;
      fill_d = '0;
      alive_d = '1;
      checks_d = '0;
    end
    first_lane_d = POS_W'(restart_i ? first_restart : enter ? first_found : first_held);

    for (int j = 0; j < SLOTS; j++) begin
      if (present[j]) begin
        unique case (state_d)
          ST_VERIFY: begin
            checked = fill_d == 3'(FILL);
            if (!checked) begin
              fill_d = fill_d + 1'b1;
            end else begin
              alive_d  = alive_d & ~fails[j];
              checks_d = (checks_d == '1) ? checks_d : checks_d + 1'b1;
            end
            if (checked) begin
              if (alive_d == '0) begin
                state_d = ST_SEARCH;
              end else if (checks_d >= checks_min && (alive_d & (alive_d - 1'b1)) == '0) begin
                state_d = ST_LOCK;
                for (int r = 0; r < 4; r++) begin
                  if (alive_d[r]) begin
                    rot_d = 2'(r);
                  end
                end
                entered = 1'b1;
                entry = COUNT_W'(j);
                entry_rot = rot_d;
                fresh = 1'b1;
                pend_d = 1'b0;
                // The all-zero window is a fixed point of the PRBS and would hold lock on a
                // constant input, so it is rejected.
                if (zero_entered[j][rot_d]) begin
                  state_d = ST_SEARCH;
                end
              end else if (checks_d == '1) begin
                state_d = ST_SEARCH;
              end
            end
          end
          ST_LOCK: begin
            pilot_rot = rot_held[j];
            for (int i = 0; i < SLOTS; i++) begin
              if (entered && entry == COUNT_W'(i)) begin
                pilot_rot = rot_entered[i][entry_rot][j];
              end
            end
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
              pend_lane_d = lane[j];
            end
            errors = errors + 2'(hit);
            hits   = hits + COUNT_W'(hit);
            over   = fresh ? over_fresh[hits] : over_held[hits];
            if (over) begin
              state_d = ST_SEARCH;
            end else if (!fresh && wrap_held[steps]) begin
              fresh = 1'b1;
              hits  = '0;
              steps = '0;
            end else begin
              steps = steps + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end

    if (state_d != ST_LOCK) begin
      pend_d = 1'b0;
    end

    // WINDOW AND HISTORY REGISTERS
    // The window is read only in LOCK and the history only in VERIFY, so both take every pilot
    // of the block. What they hold after the block leaves that state is never used.
    window_count_d = fresh ? 6'(steps) : count_plus[steps];
    window_errors_d = fresh ? 7'(hits) : errors_plus[hits];
    prbs_d = window_held[SLOTS-1];
    for (int i = 0; i < SLOTS; i++) begin
      if (entered && entry == COUNT_W'(i)) begin
        prbs_d = window_entered[i][entry_rot][SLOTS-1];
      end
    end
    quad_hist_d = hist_after[SLOTS-1];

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
      off_hot_q <= PILOT_MAX'(1);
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
      off_hot_q <= off_hot_d;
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

  `SVL_ASSERT(a_off_hot, off_hot_q == PILOT_MAX'(1) << off_q, clk_i, rst_ni)
  `SVL_ASSERT(a_state_known, state_q inside {ST_SEARCH, ST_VERIFY, ST_LOCK}, clk_i, rst_ni)
  `SVL_ASSERT(a_off_in_grid, state_q == ST_SEARCH || POS_W'(off_q) < spacing_i || restart_i, clk_i,
              rst_ni)
  `SVL_ASSERT(a_lock_one_rotation, state_q != ST_VERIFY || fill_q < 3'(FILL) || alive_q != '0,
              clk_i, rst_ni)
  `SVL_ASSERT(a_fill_bound, fill_q <= 3'(FILL), clk_i, rst_ni)
  `SVL_ASSERT(a_prbs_nonzero, state_q != ST_LOCK || prbs_q != '0, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_reach, REACH >= 1 && REACH < (1 << SEQ_W))
  `SVL_ASSERT_INIT(a_slots, SLOTS <= 3 && SLOTS <= FILL)
  `SVL_ASSERT(a_pend_in_lock, !pend_q || state_q == ST_LOCK, clk_i, rst_ni)
  `SVL_ASSERT(a_pend_new_rotation, !pend_q || pend_rot_q != rot_q, clk_i, rst_ni)
  `SVL_ASSERT(a_slip_reach, !slip_q || (slip_back_q != '0 && slip_back_q <= SEQ_W'(REACH)), clk_i,
              rst_ni)

endmodule
