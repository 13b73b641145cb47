// 2x2 frequency-domain T/2 equalizer with time-domain taps adapted from marked blocks.
module svl_fdeq
  import svl_pkg::*;
  import svl_eq_pkg::*;
  import svl_fdeq_pkg::*;
#(
    parameter  int P   = 32,
    localparam int N   = frame_len(P),
    localparam int EP  = 2 * P,
    localparam int EP4 = P / 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        restart_i,
    input  cfg_fdeq_t                   cfg_i,
    input  mod_e                        mod_i,
    input  smp_t        [       EP-1:0] x_i,
    input  smp_t        [       EP-1:0] y_i,
    input  side_t                       side_i,
    output sym_t        [        P-1:0] x_o,
    output sym_t        [        P-1:0] y_o,
    output sym_side_t                   side_o,
    input  sym_t        [      EP4-1:0] err_x_i,
    input  sym_t        [      EP4-1:0] err_y_i,
    input  side_t                       err_side_i,
    input  logic        [          1:0] err_phase_i,
    output logic signed [         15:0] centroid_o,
    output logic signed [         15:0] centroid_y_o,
    output logic                        centroid_valid_o,
    output logic                        centroid_joint_o,
    input  logic                        tap_snap_i,
    input  logic        [FD_TAP_AW-1:0] tap_addr_i,
    output logic        [         31:0] tap_rdata_o,
    input  logic        [         31:0] tap_wdata_i,
    input  logic                        tap_we_i,
    output stat_eq_t                    stat_o
);

  `include "svl_assert.svh"

  localparam int STEP_COPIES = 3;  // engine, transform, taps
  localparam int COPY_ENGINE = 0;
  localparam int COPY_FFT = 1;
  localparam int COPY_TAPS = 2;
  localparam int COEF_COPIES = 2;  // bank copies for the real and imaginary data

  // SIDEBAND TO THE BIN PRODUCTS
  // The step enables are copies of one valid bit, registered from the stage before the bin
  // products so that each drives only its own share of the engine.
  side_t [FD_BIN_STAGE-2:0] side_pipe_q;
  side_t                    side19_q;
  logic  [ STEP_COPIES-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_pipe_q <= '0;
      side19_q    <= '0;
    end else begin
      side_pipe_q <= {side_pipe_q[FD_BIN_STAGE-3:0], side_i};
      side19_q    <= side_pipe_q[FD_BIN_STAGE-2];
    end
  end

  for (genvar c = 0; c < STEP_COPIES; c++) begin : g_step
    (* keep *) logic copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= 1'b0;
      end else begin
        copy_q <= side_pipe_q[FD_BIN_STAGE-2].valid;
      end
    end

    assign step_q[c] = copy_q;
  end

  // FILTER PATH AND BANKS
  coef_t [COEF_COPIES-1:0][FD_FILTERS-1:0][N-1:0] coef;
  coef_t [          N-1:0]                        spec_x;
  coef_t [          N-1:0]                        spec_y;
  logic  [   FD_EXP_W-1:0]                        spec_exp_x;
  logic  [   FD_EXP_W-1:0]                        spec_exp_y;
  side_t                                          spec_side;
  side_t                                          filt_side;
  logic                                           bank_we;
  logic  [FD_FILTER_W-1:0]                        bank_filter;
  coef_t [          N-1:0]                        bank_wdata;
  logic                                           bank_flip;
  logic                                           bank_start;
  logic                                           bank_sel;

  svl_fdeq_filt #(
      .P(P)
  ) u_filt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (x_i),
      .y_i         (y_i),
      .side_i      (side_i),
      .coef_i      (coef),
      .x_o         (x_o),
      .y_o         (y_o),
      .spec_x_o    (spec_x),
      .spec_y_o    (spec_y),
      .spec_exp_x_o(spec_exp_x),
      .spec_exp_y_o(spec_exp_y),
      .spec_side_o (spec_side),
      .side_o      (filt_side)
  );

  svl_fdeq_bank #(
      .N     (N),
      .COPIES(COEF_COPIES)
  ) u_bank (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (bank_we),
      .filter_i(bank_filter),
      .wdata_i (bank_wdata),
      .flip_i  (bank_flip),
      .start_i (bank_start),
      .sel_o   (bank_sel),
      .coef_o  (coef)
  );

  // OUTPUT SIDEBAND
  eq_phase_e phase;
  logic      mark;
  sym_side_t side19_out;
  sym_side_t side_out_q;
  logic      mark_live;

  always_comb begin
    side19_out = '{
        valid: side19_q.valid,
        epoch: side19_q.epoch,
        mode: ERR_NONE,
        usable: phase != PH_CMA_X,
        mark: mark
    };
    if (side19_q.valid) begin
      unique case (phase)
        PH_DD:   side19_out.mode = ERR_DD;
        PH_RDE:  side19_out.mode = ERR_RDE;
        default: side19_out.mode = ERR_CMA;
      endcase
    end
  end

  svl_pipe #(
      .WIDTH($bits(sym_side_t)),
      .DEPTH(FD_OUT_PIPE),
      .RESET(1'b1)
  ) u_side_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side19_out),
      .q_o   (side_out_q)
  );

  assign side_o = side_out_q;

  // Marks of blocks older than a restart give no statistics.
  logic [FD_OUT_PIPE-1:0] mark_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pipe_q <= '0;
    end else if (restart_i) begin
      mark_pipe_q <= '0;
    end else begin
      mark_pipe_q <= {mark_pipe_q[FD_OUT_PIPE-2:0], mark};
    end
  end

  assign mark_live = mark_pipe_q[FD_OUT_PIPE-1];

  // BLOCK STATISTICS
  fd_stat_t                     stat;
  logic                         stat_empty;
  logic                         stat_pop;
  logic                         decision_freeze;
  logic       [   FD_EXP_W-1:0] decision_mu_cma;
  logic       [   FD_EXP_W-1:0] decision_mu_dd;
  logic       [   FD_EXP_W-1:0] decision_mu_rde;
  logic                         load;
  cfg_fdeq_t                    load_cfg;
  mod_e                         load_mod;
  logic                         decide;
  logic                         apply;
  eq_phase_e                    seq_phase;
  logic                         acc;
  logic       [FD_FILTER_W-1:0] acc_filter;
  fd_filter_t                   acc_step;
  logic                         read;
  logic       [FD_FILTER_W-1:0] read_filter;
  fd_filter_t                   read_taps;
  logic                         flip_update;
  eq_phase_e                    flip_phase;
  logic                         change_own;
  logic                         change_other;

  svl_fdeq_stat #(
      .P(P)
  ) u_stat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_i),
      .x_i      (x_o),
      .y_i      (y_o),
      .side_i   ('{valid: side_out_q.valid, epoch: side_out_q.epoch}),
      .mark_i   (mark_live),
      .mod_i    (mod_i),
      .pop_i    (stat_pop),
      .decide_i (decide),
      .joint_i  (seq_phase != PH_CMA_X),
      .clear_i  (change_own || change_other),
      .stat_o   (stat),
      .empty_o  (stat_empty)
  );

  // TAPS AND SEQUENCE
  svl_fdeq_taps #(
      .P(P)
  ) u_taps (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .step_i          (step_q[COPY_TAPS]),
      .load_i          (load),
      .load_cfg_i      (load_cfg),
      .load_mod_i      (load_mod),
      .freeze_o        (decision_freeze),
      .mu_cma_shift_o  (decision_mu_cma),
      .mu_dd_shift_o   (decision_mu_dd),
      .mu_rde_shift_o  (decision_mu_rde),
      .decide_i        (decide),
      .decide_stat_i   (stat),
      .apply_i         (apply),
      .seq_phase_o     (seq_phase),
      .acc_i           (acc),
      .acc_filter_i    (acc_filter),
      .acc_step_i      (acc_step),
      .read_i          (read),
      .read_filter_i   (read_filter),
      .read_taps_o     (read_taps),
      .flip_i          (bank_flip),
      .flip_update_i   (flip_update),
      .flip_phase_i    (flip_phase),
      .phase_o         (phase),
      .change_own_o    (change_own),
      .change_other_o  (change_other),
      .start_o         (bank_start),
      .centroid_o      (centroid_o),
      .centroid_y_o    (centroid_y_o),
      .centroid_valid_o(centroid_valid_o),
      .centroid_joint_o(centroid_joint_o),
      .tap_snap_i      (tap_snap_i),
      .tap_addr_i      (tap_addr_i),
      .tap_rdata_o     (tap_rdata_o),
      .tap_wdata_i     (tap_wdata_i),
      .tap_we_i        (tap_we_i),
      .stat_o          (stat_o)
  );

  // ADAPTATION ENGINE
  svl_fdeq_engine #(
      .P(P)
  ) u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .cfg_i         (cfg_i),
      .mod_i         (mod_i),
      .step_i        (step_q[COPY_ENGINE]),
      .step_fft_i    (step_q[COPY_FFT]),
      .epoch_i       (side19_q.epoch),
      .spec_x_i      (spec_x),
      .spec_y_i      (spec_y),
      .spec_exp_x_i  (spec_exp_x),
      .spec_exp_y_i  (spec_exp_y),
      .phase_i       (phase),
      .mark_o        (mark),
      .err_x_i       (err_x_i),
      .err_y_i       (err_y_i),
      .err_side_i    (err_side_i),
      .err_phase_i   (err_phase_i),
      .stat_empty_i  (stat_empty),
      .stat_pop_o    (stat_pop),
      .freeze_i      (decision_freeze),
      .mu_cma_shift_i(decision_mu_cma),
      .mu_dd_shift_i (decision_mu_dd),
      .mu_rde_shift_i(decision_mu_rde),
      .load_o        (load),
      .load_cfg_o    (load_cfg),
      .load_mod_o    (load_mod),
      .decide_o      (decide),
      .apply_o       (apply),
      .seq_phase_i   (seq_phase),
      .acc_o         (acc),
      .acc_filter_o  (acc_filter),
      .acc_step_o    (acc_step),
      .read_o        (read),
      .read_filter_o (read_filter),
      .read_taps_i   (read_taps),
      .flip_update_o (flip_update),
      .flip_phase_o  (flip_phase),
      .change_own_i  (change_own),
      .change_other_i(change_other),
      .bank_we_o     (bank_we),
      .bank_filter_o (bank_filter),
      .bank_wdata_o  (bank_wdata),
      .bank_flip_o   (bank_flip)
  );

  // ASSERTIONS
  `SVL_ASSERT(a_steps_agree, step_q == {STEP_COPIES{side19_q.valid}}, clk_i, rst_ni)
  `SVL_ASSERT(a_spectra_aligned, spec_side == side19_q, clk_i, rst_ni)
  `SVL_ASSERT(a_output_aligned, filt_side == side_t'{valid: side_o.valid, epoch: side_o.epoch},
              clk_i, rst_ni)
  `SVL_ASSERT(a_mark_on_valid, !mark || side19_q.valid, clk_i, rst_ni)
  `SVL_ASSERT(a_bank_select_known, !$isunknown(bank_sel), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_centroid_known, centroid_valid_o, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_latency, FD_BIN_STAGE + FD_OUT_PIPE == LAT_FDEQ)

endmodule
