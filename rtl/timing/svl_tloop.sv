// Timing recovery loop: Gardner tracking with a spectral-line preload, lock detector and centroid bias.
module svl_tloop
  import svl_pkg::*;
#(
    parameter  int P  = 32,
    localparam int EP = 2 * P
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  cfg_tl_t                      cfg_i,
    input  smp_t        [        EP-1:0] cd_x_i,
    input  smp_t        [        EP-1:0] cd_y_i,
    input  side_t                        cd_side_i,
    input  smp_t        [        EP-1:0] eb_x_i,
    input  smp_t        [        EP-1:0] eb_y_i,
    input  side_t                        eb_side_i,
    input  logic                         eb_parity_i,
    input  logic signed [          15:0] centroid_i,
    input  logic                         centroid_valid_i,
    input  logic signed [          15:0] centroid_y_i,
    input  logic                         centroid_joint_i,
    output logic        [NCO_FRAC_W-1:0] nco_delta_o,
    output logic                         nco_load_o,
    output logic        [  NCO_FRAC_W:0] nco_phase_o,
    output stat_tl_t                     stat_o
);

  `include "svl_assert.svh"

  localparam int GAIN_W = 5;
  localparam int SUM_W = 2 * SMP_W + 2 + $clog2(EP);
  localparam int INTEG_W = 32;
  localparam int INTEG_FRAC = 8;
  localparam int STEP_W = 17;
  localparam int ANG_W = 20;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = INTEG_W'(1) << (16 + INTEG_FRAC);
  localparam logic signed [INTEG_W-1:0] STEP_MAX = INTEG_W'(1) << 16;
  localparam int HOLD_CYCLES = 16;
  localparam int CENT_SETTLE = 1024;  // centroid pulses after lock before any is used
  localparam int CENT_W = 32;

  typedef enum logic [2:0] {
    ST_START = 3'd0,
    ST_ACQ   = 3'd1,
    ST_SOLVE = 3'd2,
    ST_HOLD  = 3'd3,
    ST_TRACK = 3'd4
  } state_e;

  state_e state_q;
  logic signed [SUM_W-1:0] bias_q;  // tap-centroid bias on the detector output

  // WORKING CONFIGURATION
  // Acquisition fields follow the CD stream and loop gains the EB stream, each
  // reloaded on the first valid block of a new epoch.
  logic acq_en_q, est_epoch_q, est_loaded_q;
  logic form_q;  // determinant form
  logic [3:0] acq_log2_q;
  logic [15:0] acq_timeout_q;
  logic [GAIN_W-1:0] kp_shift_q, ki_shift_q;
  logic [3:0] lock_win_log2_q;
  logic [15:0] lock_on_q, lock_off_q;
  logic cent_en_q;
  logic [4:0] cent_shift_q;
  logic [7:0] cent_dead_q;
  logic loop_epoch_q, loop_loaded_q;
  logic est_reload, loop_reload;
  logic acq_en;
  logic [3:0] acq_log2;
  logic [15:0] acq_timeout;
  logic [GAIN_W-1:0] kp_shift, ki_shift;
  logic [3:0] lock_win_log2;
  logic [15:0] lock_on, lock_off;

  assign est_reload = cd_side_i.valid && (!est_loaded_q || cd_side_i.epoch != est_epoch_q);
  assign loop_reload = eb_side_i.valid && (!loop_loaded_q || eb_side_i.epoch != loop_epoch_q);
  assign acq_en = est_reload ? cfg_i.acq_en : acq_en_q;
  assign acq_log2 = est_reload ? cfg_i.acq_log2 : acq_log2_q;
  assign acq_timeout = est_reload ? cfg_i.acq_timeout : acq_timeout_q;
  assign kp_shift = loop_reload ? cfg_i.kp_shift : kp_shift_q;
  assign ki_shift = loop_reload ? cfg_i.ki_shift : ki_shift_q;
  assign lock_win_log2 = loop_reload ? cfg_i.lock_win_log2 : lock_win_log2_q;
  assign lock_on = loop_reload ? cfg_i.lock_on : lock_on_q;
  assign lock_off = loop_reload ? cfg_i.lock_off : lock_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_en_q        <= 1'b0;
      form_q          <= 1'b0;
      acq_log2_q      <= '0;
      acq_timeout_q   <= '0;
      est_epoch_q     <= 1'b0;
      est_loaded_q    <= 1'b0;
      kp_shift_q      <= '0;
      ki_shift_q      <= '0;
      lock_win_log2_q <= '0;
      lock_on_q       <= '0;
      lock_off_q      <= '0;
      cent_en_q       <= 1'b0;
      cent_shift_q    <= '0;
      cent_dead_q     <= '0;
      loop_epoch_q    <= 1'b0;
      loop_loaded_q   <= 1'b0;
    end else begin
      if (est_reload) begin
        acq_en_q      <= cfg_i.acq_en;
        form_q        <= cfg_i.ted_det;
        acq_log2_q    <= cfg_i.acq_log2;
        acq_timeout_q <= cfg_i.acq_timeout;
        est_epoch_q   <= cd_side_i.epoch;
        est_loaded_q  <= 1'b1;
      end
      if (loop_reload) begin
        kp_shift_q    <= cfg_i.kp_shift;
        ki_shift_q    <= cfg_i.ki_shift;
        lock_win_log2_q <= cfg_i.lock_win_log2;
        lock_on_q <= cfg_i.lock_on;
        lock_off_q <= cfg_i.lock_off;
        cent_en_q <= cfg_i.cent_en;
        cent_shift_q <= cfg_i.cent_shift;
        cent_dead_q <= cfg_i.cent_dead;
        loop_epoch_q  <= eb_side_i.epoch;
        loop_loaded_q <= 1'b1;
      end
    end
  end

  // RESTART
  // The time-out pulse restarts the loop exactly as restart_i does. A change
  // of form raises the same pulse, so blocks of two forms never share a
  // pipeline.
  logic restart, acq_restart_q, form_change;

  assign restart = restart_i || acq_restart_q;
  assign form_change = est_reload && est_loaded_q && cfg_i.ted_det != form_q && !restart;

  // ESTIMATOR
  logic est_count, est_last, est_done;
  logic [STEP_W-1:0] est_delta;
  logic [ ANG_W-1:0] est_centre;

  assign est_count = (state_q == ST_START && acq_en) || state_q == ST_ACQ;

  svl_tloop_est #(
      .P(P)
  ) u_est (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (restart),
      .count_i   (est_count),
      .acq_log2_i(acq_log2),
      .x_i       (cd_x_i),
      .y_i       (cd_y_i),
      .valid_i   (cd_side_i.valid),
      .det_i     (form_q),
      .last_o    (est_last),
      .done_o    (est_done),
      .delta_o   (est_delta),
      .centre_o  (est_centre)
  );

  // DETECTOR
  localparam int LOCK_W = 2 * SMP_W + $clog2(EP);

  logic signed [SUM_W-1:0] ted_sum, det_sum;
  logic ted_use, det_use;
  logic [GAIN_W-1:0] ted_kp_shift, ted_ki_shift, det_kp_shift, det_ki_shift;
  logic [LOCK_W-1:0] det_mid, det_cen;

  svl_tloop_ted #(
      .P(P)
  ) u_ted (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (restart),
      .x_i           (eb_x_i),
      .y_i           (eb_y_i),
      .valid_i       (eb_side_i.valid),
      .use_i         (state_q == ST_TRACK),
      .kp_shift_i    (kp_shift),
      .ki_shift_i    (ki_shift),
      .det_i         (form_q),
      .sum_o         (ted_sum),
      .use_o         (ted_use),
      .kp_shift_o    (ted_kp_shift),
      .ki_shift_o    (ted_ki_shift),
      .det_sum_o     (det_sum),
      .det_use_o     (det_use),
      .det_kp_shift_o(det_kp_shift),
      .det_ki_shift_o(det_ki_shift),
      .det_mid_o     (det_mid),
      .det_cen_o     (det_cen)
  );

  // STATE
  logic [$clog2(HOLD_CYCLES)-1:0] hold_q;
  logic preload;

  assign preload = state_q == ST_SOLVE && est_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_START;
      hold_q  <= '0;
    end else if (restart) begin
      state_q <= ST_START;
      hold_q  <= '0;
    end else begin
      unique case (state_q)
        ST_START: begin
          if (cd_side_i.valid) begin
            state_q <= acq_en ? ST_ACQ : ST_TRACK;
          end
        end
        ST_ACQ: begin
          if (est_last) begin
            state_q <= ST_SOLVE;
          end
        end
        ST_SOLVE: begin
          if (est_done) begin
            state_q <= ST_HOLD;
            hold_q  <= '0;
          end
        end
        ST_HOLD: begin
          hold_q <= hold_q + 1'b1;
          if (hold_q == $bits(hold_q)'(HOLD_CYCLES - 1)) begin
            state_q <= ST_TRACK;
          end
        end
        ST_TRACK: ;
        default:  state_q <= ST_START;
      endcase
    end
  end

  // LOOP FILTER
  // Shift, integrate and sum sit in three cycles so that no stage holds more
  // than one add behind a barrel shift.
  logic signed [SUM_W:0] ted_biased;
  logic signed [SUM_W:0] prop_q, integ_step_q, prop2_q;
  logic use1_q, use2_q;
  logic signed [INTEG_W-1:0] integ_q;
  logic signed [INTEG_W:0] integ_sum;
  logic signed [INTEG_W:0] step_sum;
  logic [STEP_W-1:0] delta_q;

  logic signed [SUM_W-1:0] loop_sum;
  logic [GAIN_W-1:0] loop_kp_shift, loop_ki_shift;

  assign loop_sum = det_use ? det_sum : ted_sum;
  assign loop_kp_shift = det_use ? det_kp_shift : ted_kp_shift;
  assign loop_ki_shift = det_use ? det_ki_shift : ted_ki_shift;
  assign ted_biased = (SUM_W + 1)'(loop_sum) - (SUM_W + 1)'(bias_q);

  always_ff @(posedge clk_i) begin
    prop_q       <= ted_biased >>> loop_kp_shift;
    integ_step_q <= ted_biased >>> loop_ki_shift;
    prop2_q      <= prop_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use1_q <= 1'b0;
      use2_q <= 1'b0;
    end else if (restart) begin
      use1_q <= 1'b0;
      use2_q <= 1'b0;
    end else begin
      use1_q <= ted_use || det_use;
      use2_q <= use1_q;
    end
  end

  assign integ_sum = (INTEG_W + 1)'(integ_q) + (INTEG_W + 1)'(integ_step_q);
  assign step_sum  = (INTEG_W + 1)'(integ_q >>> INTEG_FRAC) + (INTEG_W + 1)'(prop2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      delta_q <= '0;
    end else if (restart) begin
      integ_q <= '0;
      delta_q <= '0;
    end else if (preload) begin
      integ_q <= INTEG_W'(est_delta) <<< INTEG_FRAC;
      delta_q <= est_delta;
    end else begin
      if (use1_q) begin
        if (integ_sum < 0) begin
          integ_q <= '0;
        end else if (integ_sum > (INTEG_W + 1)'(INTEG_MAX)) begin
          integ_q <= INTEG_MAX;
        end else begin
          integ_q <= INTEG_W'(integ_sum);
        end
      end
      if (use2_q) begin
        if (step_sum < 0) begin
          delta_q <= '0;
        end else if (step_sum > (INTEG_W + 1)'(STEP_MAX)) begin
          delta_q <= STEP_W'(STEP_MAX);
        end else begin
          delta_q <= STEP_W'(step_sum);
        end
      end
    end
  end

  assign nco_delta_o = NCO_FRAC_W'(delta_q);

  // PRELOAD
  logic load_q;
  logic [NCO_FRAC_W:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q  <= 1'b0;
      phase_q <= '0;
    end else begin
      load_q <= preload && !restart;
      if (preload) begin
        // Odd parity: output 0 lands on an odd EB position, so it is moved to
        // a midpoint one input sample later. The determinant form takes
        // either parity and a position below one sample.
        if (form_q) begin
          phase_q <= {1'b0, est_centre, 4'b0};
        end else begin
          phase_q <= {est_centre, 5'b0} + {eb_parity_i, {NCO_FRAC_W{1'b0}}};
        end
      end
    end
  end

  assign nco_load_o  = load_q;
  assign nco_phase_o = phase_q;

  // LOCK DETECTOR
  logic lock_metric_valid;
  logic [15:0] lock_metric, lock_metric_on, lock_metric_off;

  svl_tloop_lock #(
      .P(P)
  ) u_lock (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (restart),
      .x_i           (eb_x_i),
      .y_i           (eb_y_i),
      .use_i         (eb_side_i.valid && state_q == ST_TRACK && !form_q),
      .det_use_i     (eb_side_i.valid && state_q == ST_TRACK && form_q),
      .det_mid_i     (det_mid),
      .det_cen_i     (det_cen),
      .win_log2_i    (lock_win_log2),
      .on_i          (lock_on),
      .off_i         (lock_off),
      .metric_valid_o(lock_metric_valid),
      .metric_o      (lock_metric),
      .on_o          (lock_metric_on),
      .off_o         (lock_metric_off)
  );

  // STATUS
  logic acq_done_q, lock_q;
  logic [15:0] metric_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_done_q <= 1'b0;
      lock_q     <= 1'b0;
      metric_q   <= '1;
    end else if (restart) begin
      acq_done_q <= 1'b0;
      lock_q     <= 1'b0;
      metric_q   <= '1;
    end else begin
      if (preload) begin
        acq_done_q <= 1'b1;
      end
      if (lock_metric_valid) begin
        metric_q <= lock_metric;
        if (!lock_q && lock_metric <= lock_metric_on) begin
          lock_q <= 1'b1;
        end else if (lock_q && lock_metric > lock_metric_off) begin
          lock_q <= 1'b0;
        end
      end
    end
  end

  assign stat_o = '{
          acq_done: acq_done_q,
          lock: lock_q,
          freq: integ_q,
          lock_metric: metric_q,
          acq_restart: acq_restart_q
      };

  // ACQUISITION TIME-OUT
  // Blocks count whenever lock is low, after a first lock as well, so a loop
  // that loses lock without LOS starts acquisition again on its own. A lock dip
  // shorter than the time-out clears the count and leaves the loops behind the
  // EB alone.
  logic [15:0] timeout_count_q;
  logic [15:0] timeout_next;
  logic timeout_fire;

  assign timeout_next = timeout_count_q + 16'(timeout_count_q != '1);
  assign timeout_fire = !restart && !lock_q && cd_side_i.valid && acq_timeout != '0
      && timeout_next >= acq_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_count_q <= '0;
      acq_restart_q   <= 1'b0;
    end else begin
      acq_restart_q <= timeout_fire || form_change;

      if (restart || lock_q || timeout_fire) begin
        timeout_count_q <= '0;
      end else if (cd_side_i.valid) begin
        timeout_count_q <= timeout_next;
      end
    end
  end

  // TAP CENTROID
  // The equalizer needs time after lock to converge, so the first pulses are
  // only counted.
  localparam int CENT_LEAK = 9;  // A loses A >>> CENT_LEAK on every pulse
  localparam logic signed [CENT_W-1:0] CENT_MAX = {1'b0, {(CENT_W - 1) {1'b1}}};
  localparam logic signed [CENT_W-1:0] CENT_MIN = {1'b1, {(CENT_W - 1) {1'b0}}};
  localparam logic signed [SUM_W-1:0] BIAS_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam logic signed [SUM_W-1:0] BIAS_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  logic [$clog2(CENT_SETTLE+1)-1:0] settle_q;
  logic signed [CENT_W-1:0] cent_acc_q;
  logic signed [16:0] cent_excess, cent_excess_q;
  logic cent_use, cent_pulse_q;
  logic signed [  CENT_W:0] cent_next;
  logic signed [CENT_W-1:0] cent_shifted;

  assign cent_use = centroid_valid_i && cent_en_q && lock_q && settle_q == $bits(
      settle_q
  )'(CENT_SETTLE);

  // The determinant form locks at the mean of the two states, so it takes the
  // mean of both centroids, and nothing while Y is not yet seeded.
  logic signed [15:0] centroid_in;

  always_comb begin
    if (!form_q) centroid_in = centroid_i;
    else if (centroid_joint_i)
      centroid_in = 16'((17'(centroid_i) + 17'(centroid_y_i) + 17'sd1) >>> 1);
    else centroid_in = '0;
  end

  // The pulse is judged against the registered configuration and added one
  // cycle later, which keeps the EB epoch compare out of the accumulator.
  always_comb begin
    logic signed [16:0] centroid;
    logic signed [16:0] dead;
    centroid = 17'(centroid_in);
    dead = 17'(cent_dead_q);
    if (centroid > dead) cent_excess = centroid - dead;
    else if (centroid < -dead) cent_excess = centroid + dead;
    else cent_excess = '0;
  end

  // Every pulse leaks part of A, used or not. The bias then settles at a
  // fixed multiple of the centroid excess instead of winding up behind the
  // equalizer's own lag, and it fades while the centroid is not trusted.
  assign cent_next = (CENT_W + 1)'(cent_acc_q) + ((CENT_W + 1)'(cent_excess_q) <<< 8)
      - (CENT_W + 1)'(cent_acc_q >>> CENT_LEAK);
  assign cent_shifted = cent_acc_q >>> cent_shift_q;

  always_ff @(posedge clk_i) begin
    cent_excess_q <= cent_use ? cent_excess : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q     <= '0;
      cent_pulse_q <= 1'b0;
      cent_acc_q   <= '0;
      bias_q       <= '0;
    end else begin
      if (restart || !lock_q) begin
        settle_q <= '0;
      end else if (centroid_valid_i && settle_q != $bits(settle_q)'(CENT_SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end

      cent_pulse_q <= centroid_valid_i && cent_en_q && !restart;

      if (restart || !cent_en_q) begin
        cent_acc_q <= '0;
      end else if (cent_pulse_q) begin
        if (cent_next > (CENT_W + 1)'(CENT_MAX)) cent_acc_q <= CENT_MAX;
        else if (cent_next < (CENT_W + 1)'(CENT_MIN)) cent_acc_q <= CENT_MIN;
        else cent_acc_q <= CENT_W'(cent_next);
      end

      if (cent_shifted > CENT_W'(BIAS_MAX)) bias_q <= BIAS_MAX;
      else if (cent_shifted < CENT_W'(BIAS_MIN)) bias_q <= BIAS_MIN;
      else bias_q <= SUM_W'(cent_shifted);
    end
  end

  // ASSERTIONS
  `SVL_ASSERT(a_delta_range, delta_q <= STEP_W'(STEP_MAX), clk_i, rst_ni)
  `SVL_ASSERT(a_integ_range, integ_q >= 0 && integ_q <= INTEG_MAX, clk_i, rst_ni)
  `SVL_ASSERT(a_load_pulse, nco_load_o |=> !nco_load_o, clk_i, rst_ni)
  `SVL_ASSERT(a_timeout_pulse, stat_o.acq_restart |=> !stat_o.acq_restart, clk_i, rst_ni)
  `SVL_ASSERT(a_timeout_unlocked, stat_o.acq_restart |-> !$past(lock_q) || $past(form_change),
              clk_i, rst_ni)
  `SVL_ASSERT(a_quiet_acq, state_q inside {ST_START, ST_ACQ, ST_SOLVE} |-> delta_q == '0, clk_i,
              rst_ni)
  `SVL_ASSERT(a_use_track, !(ted_use || det_use) || state_q == ST_TRACK || restart, clk_i, rst_ni)
  `SVL_ASSERT(a_use_form, !(ted_use && det_use), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_outputs_known, {nco_delta_o, nco_load_o, stat_o}, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_log2, $bits(cfg_i.acq_log2) == 4)

endmodule
