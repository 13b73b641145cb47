// Time-domain taps, start-up sequence, tap centroid and tap access of the frequency-domain equalizer.
module svl_fdeq_taps
  import svl_pkg::*;
  import svl_eq_pkg::*;
  import svl_fdeq_pkg::*;
#(
    parameter int P = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic restart_i,
    input logic step_i,  // engine pipelines advance
    // decision configuration, pass two
    input logic load_i,
    input cfg_fdeq_t load_cfg_i,  // copy carried by the update
    input mod_e load_mod_i,
    output logic freeze_o,
    output logic [FD_EXP_W-1:0] mu_cma_shift_o,
    output logic [FD_EXP_W-1:0] mu_dd_shift_o,
    output logic [FD_EXP_W-1:0] mu_rde_shift_o,
    // decision and seed, pass two
    input logic decide_i,
    input fd_stat_t decide_stat_i,
    input logic apply_i,
    output eq_phase_e seq_phase_o,  // phase after the last decision
    // accumulation, pass two
    input logic acc_i,
    input logic [FD_FILTER_W-1:0] acc_filter_i,
    input fd_filter_t acc_step_i,
    // tap reads, pass three
    input logic read_i,
    input logic [FD_FILTER_W-1:0] read_filter_i,
    output fd_filter_t read_taps_o,
    // flip of the select
    input logic flip_i,
    input logic flip_update_i,  // the flip puts an update in force
    input eq_phase_e flip_phase_i,
    output eq_phase_e phase_o,  // phase in force
    // update epoch changes
    output logic change_own_o,  // seed, X restart or decision mod change
    output logic change_other_o,  // tap write from the registers
    output logic start_o,  // banks take the start transform
    // centroid
    output logic signed [15:0] centroid_o,
    output logic signed [15:0] centroid_y_o,
    output logic centroid_valid_o,
    output logic centroid_joint_o,
    // tap access
    input logic tap_snap_i,
    input logic [FD_TAP_AW-1:0] tap_addr_i,
    output logic [31:0] tap_rdata_o,
    input logic [31:0] tap_wdata_i,
    input logic tap_we_i,
    output stat_eq_t stat_o
);

  `include "svl_assert.svh"

  localparam int COUNT_W = 16;
  localparam int RUN_W = 8;
  localparam int SUM_W = TAP_W + 1;
  localparam int CORR_J = P - FD_CORR_FIRST;  // symbols per lag
  localparam int LIMIT_W = 16 + $clog2(64 * CORR_J + 1);
  localparam int TAP_MAX = (1 << (TAP_W - 1)) - 1;
  localparam int TAP_MIN = -(1 << (TAP_W - 1));
  localparam int LAST = FD_TAPS - 1;

  function automatic logic signed [TAP_W-1:0] add_sat(logic signed [TAP_W-1:0] tap,
                                                      logic signed [TAP_W-1:0] step);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(tap) + SUM_W'(step);
    if (sum > SUM_W'(TAP_MAX)) return TAP_W'(TAP_MAX);
    if (sum < SUM_W'(TAP_MIN)) return TAP_W'(TAP_MIN);
    return sum[TAP_W-1:0];
  endfunction

  // DECISION CONFIGURATION
  logic      primed_q;
  // u_log2 has its own marking copy in the engine.
  // verilator lint_off UNUSEDSIGNAL
  cfg_fdeq_t cfg_q;
  // verilator lint_on UNUSEDSIGNAL
  mod_e      mod_q;
  logic      mod_change;

  assign mod_change = load_i && primed_q && load_mod_i != mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      cfg_q    <= '0;
      mod_q    <= MOD_QPSK;
    end else if (load_i) begin
      primed_q <= 1'b1;
      cfg_q    <= load_cfg_i;
      mod_q    <= load_mod_i;
    end
  end

  assign freeze_o       = cfg_q.freeze;
  assign mu_cma_shift_o = cfg_q.mu_cma_shift;
  assign mu_dd_shift_o  = cfg_q.mu_dd_shift;
  assign mu_rde_shift_o = cfg_q.mu_rde_shift;

  // SEQUENCE DECISION
  eq_phase_e               seq_phase_q;
  logic      [COUNT_W-1:0] count_q;  // updates in this phase, saturating
  logic      [COUNT_W-1:0] count_next;
  logic      [  RUN_W-1:0] run_q;  // passing X-only updates in a row
  logic      [  RUN_W-1:0] run_pass;
  logic      [        7:0] restarts_q;
  logic      [        7:0] reseeds_q;
  logic                    qam;
  logic                    converged;
  logic                    correlated;
  logic      [LIMIT_W-1:0] corr_limit;
  eq_phase_e               phase_next;
  logic                    seed;
  logic                    restart_x;
  logic                    count_clear;

  // 65536 M > 64 J corr_thresh holds exactly when M exceeds the integer part of the right side
  // over 65536, because M is an integer.
  assign corr_limit = LIMIT_W'((LIMIT_W'(cfg_q.corr_thresh) * LIMIT_W'(64 * CORR_J)) >> 16);

  assign count_next = (count_q == '1) ? count_q : count_q + 1'b1;
  assign converged = decide_stat_i.disp < cfg_q.conv_thresh;
  assign run_pass = !converged ? '0 : (run_q == '1) ? run_q : run_q + 1'b1;
  assign correlated = seq_phase_q != PH_CMA_X && decide_stat_i.last && cfg_q.corr_thresh != '0 &&
      LIMIT_W'(decide_stat_i.corr) > corr_limit;
  assign qam = mod_q == MOD_16QAM;

  always_comb begin
    phase_next = seq_phase_q;
    seed = 1'b0;
    restart_x = 1'b0;
    unique case (seq_phase_q)
      PH_CMA_X: begin
        if (cfg_q.conv_count == '0) begin
          seed = count_next >= cfg_q.cma_x_updates;
        end else if (run_pass >= cfg_q.conv_count) begin
          seed = 1'b1;
        end else begin
          restart_x = count_next >= cfg_q.cma_x_updates;
        end
        if (seed) phase_next = PH_CMA_XY;
      end
      PH_CMA_XY: begin
        if (correlated) begin
          seed = 1'b1;
        end else if (count_next >= cfg_q.cma_xy_updates) begin
          if (qam) begin
            phase_next = PH_RDE;
          end else if (cfg_q.dd_en) begin
            phase_next = PH_DD;
          end
        end
      end
      PH_RDE: begin
        if (correlated) begin
          seed = 1'b1;
        end else if (!qam) begin
          phase_next = PH_CMA_XY;
        end else if (count_next >= cfg_q.rde_updates && cfg_q.dd_en) begin
          phase_next = PH_DD;
        end
      end
      default: begin
        if (correlated) begin
          seed = 1'b1;
        end else if (!cfg_q.dd_en) begin
          phase_next = qam ? PH_RDE : PH_CMA_XY;
        end
      end
    endcase
  end

  assign count_clear = seed || restart_x || (seq_phase_q == PH_CMA_XY && phase_next == PH_RDE);

  logic       seed_q;  // written at the next apply
  logic       restart_x_q;
  logic [1:0] start_q;  // (new restart count - 1) mod 4

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_phase_q <= PH_CMA_X;
      count_q     <= '0;
      run_q       <= '0;
      restarts_q  <= '0;
      reseeds_q   <= '0;
      seed_q      <= 1'b0;
      restart_x_q <= 1'b0;
      start_q     <= '0;
    end else if (restart_i) begin
      seq_phase_q <= PH_CMA_X;
      count_q     <= '0;
      run_q       <= '0;
      restarts_q  <= '0;
      reseeds_q   <= '0;
      seed_q      <= 1'b0;
      restart_x_q <= 1'b0;
      start_q     <= '0;
    end else if (decide_i) begin
      seq_phase_q <= phase_next;
      count_q     <= count_clear ? '0 : count_next;
      run_q       <= (seq_phase_q == PH_CMA_X && !seed && !restart_x) ? run_pass : '0;
      restarts_q  <= restarts_q + 8'(restart_x);
      reseeds_q   <= reseeds_q + 8'(seed && seq_phase_q != PH_CMA_X);
      seed_q      <= seed;
      restart_x_q <= restart_x;
      start_q     <= restarts_q[1:0];
    end else if (apply_i) begin
      seed_q      <= 1'b0;
      restart_x_q <= 1'b0;
    end
  end

  assign seq_phase_o = seq_phase_q;

  // TAP WRITE DECODE
  logic [FD_FILTERS-1:0][FD_TAPS-1:0] write_hit;

  always_comb begin
    for (int f = 0; f < FD_FILTERS; f++) begin
      for (int k = 0; k < FD_TAPS; k++) begin
        write_hit[f][k] = tap_we_i && tap_addr_i == FD_TAP_AW'(f * FD_TAPS + k);
      end
    end
  end

  // TAPS
  fd_taps_t tap_q;
  fd_taps_t tap_d;
  logic     seed_now;
  logic     restart_now;

  assign seed_now    = apply_i && seed_q;
  assign restart_now = apply_i && restart_x_q;

  always_comb begin
    tap_d = tap_q;

    // accumulation
    for (int f = 0; f < FD_FILTERS; f++) begin
      if (acc_i && acc_filter_i == FD_FILTER_W'(f)) begin
        for (int k = 0; k < FD_TAPS; k++) begin
          tap_d[f][k].re = add_sat(tap_q[f][k].re, acc_step_i[k].re);
          tap_d[f][k].im = add_sat(tap_q[f][k].im, acc_step_i[k].im);
        end
      end
    end

    // X restart from start r
    if (restart_now) begin
      tap_d[F_XX] = '0;
      tap_d[F_XY] = '0;
      tap_d[F_XX][FD_CENTRE].re = TAP_W'(FD_START_XX);
      unique case (start_q)
        2'd0: tap_d[F_XY][FD_CENTRE].re = TAP_W'(FD_START_XY);
        2'd1: tap_d[F_XY][FD_CENTRE].im = TAP_W'(FD_START_XY);
        2'd2: tap_d[F_XY][FD_CENTRE].re = -TAP_W'(FD_START_XY);
        default: tap_d[F_XY][FD_CENTRE].im = -TAP_W'(FD_START_XY);
      endcase
    end

    // Y seeded from the X filters, conjugated and time reversed
    if (seed_now) begin
      for (int k = 0; k < FD_TAPS; k++) begin
        tap_d[F_YY][k].re = tap_q[F_XX][LAST-k].re;
        tap_d[F_YY][k].im = neg_sat(tap_q[F_XX][LAST-k].im);
        tap_d[F_YX][k].re = neg_sat(tap_q[F_XY][LAST-k].re);
        tap_d[F_YX][k].im = tap_q[F_XY][LAST-k].im;
      end
    end

    // register writes take precedence
    for (int f = 0; f < FD_FILTERS; f++) begin
      for (int k = 0; k < FD_TAPS; k++) begin
        if (write_hit[f][k]) begin
          tap_d[f][k] = tap_wdata_i;
        end
      end
    end
  end

  localparam tap_t SPIKE = '{re: TAP_W'(TAP_INIT), im: '0};

  function automatic tap_t start_tap(int f, int k);
    return (k == FD_CENTRE && (f == F_XX || f == F_YY)) ? SPIKE : '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < FD_FILTERS; f++) begin
        for (int k = 0; k < FD_TAPS; k++) begin
          tap_q[f][k] <= start_tap(f, k);
        end
      end
    end else if (restart_i) begin
      for (int f = 0; f < FD_FILTERS; f++) begin
        for (int k = 0; k < FD_TAPS; k++) begin
          tap_q[f][k] <= start_tap(f, k);
        end
      end
    end else begin
      tap_q <= tap_d;
    end
  end

  assign read_taps_o = tap_q[read_filter_i];
  assign start_o = restart_i;
  assign change_own_o = !restart_i && (seed_now || restart_now || mod_change);
  assign change_other_o = !restart_i && tap_we_i && tap_addr_i < FD_TAP_AW'(FD_TAP_WORDS);

  // PHASE IN FORCE
  eq_phase_e               phase_q;
  logic      [COUNT_W-1:0] updates_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PH_CMA_X;
      updates_q <= '0;
    end else if (restart_i) begin
      phase_q   <= PH_CMA_X;
      updates_q <= '0;
    end else if (flip_i && flip_update_i) begin
      phase_q   <= flip_phase_i;
      updates_q <= updates_q + 1'b1;
    end
  end

  assign phase_o = phase_q;

  // SNAPSHOT
  logic [FD_TAP_WORDS-1:0][31:0] snap_q;
  logic [            31:0]       rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < FD_TAP_WORDS; w++) begin
        snap_q[w] <= '0;
      end
    end else if (tap_snap_i) begin
      for (int f = 0; f < FD_FILTERS; f++) begin
        for (int k = 0; k < FD_TAPS; k++) begin
          snap_q[f*FD_TAPS+k] <= tap_q[f][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (tap_addr_i < FD_TAP_AW'(FD_TAP_WORDS)) begin
      rdata_q <= snap_q[tap_addr_i];
    end else begin
      rdata_q <= '0;
    end
  end

  assign tap_rdata_o = rdata_q;

  // CENTROID
  svl_fdeq_centroid u_centroid (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .step_i          (step_i),
      .read_i          (read_i),
      .read_filter_i   (read_filter_i),
      .read_taps_i     (read_taps_o),
      .flip_i          (flip_i),
      .joint_i         ((flip_update_i ? flip_phase_i : phase_q) != PH_CMA_X),
      .centroid_o      (centroid_o),
      .centroid_y_o    (centroid_y_o),
      .centroid_valid_o(centroid_valid_o),
      .centroid_joint_o(centroid_joint_o)
  );

  assign stat_o = '{
          phase: {1'b0, phase_q},
          updates: updates_q,
          restarts: restarts_q,
          reseeds: reseeds_q,
          centroid: centroid_o
      };

  // ASSERTIONS
  `SVL_ASSERT(a_decide_apply_apart, !(decide_i && apply_i), clk_i, rst_ni)
  `SVL_ASSERT(a_acc_not_apply, !(acc_i && apply_i), clk_i, rst_ni)
  `SVL_ASSERT(a_rde_only_qam,
              !(decide_i && seq_phase_q == PH_CMA_XY && phase_next == PH_RDE) || qam, clk_i, rst_ni)
  `SVL_ASSERT(a_seed_or_restart, !(seed_q && restart_x_q), clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_corr_lanes, P - FD_CORR_FIRST >= FD_HISTORY)

endmodule
