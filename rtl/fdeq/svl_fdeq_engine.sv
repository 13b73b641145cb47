// Adaptation engine of the frequency-domain equalizer: marking, three passes on one transform, bank writes.
module svl_fdeq_engine
  import svl_pkg::*;
  import svl_eq_pkg::*;
  import svl_fdeq_pkg::*;
  import svl_fft_pkg::DATA_W;
  import svl_fft_pkg::EXP_W;
  import svl_fft_pkg::bitrev;
#(
    parameter  int P   = 32,
    localparam int N   = frame_len(P),
    localparam int EP4 = P / 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  cfg_fdeq_t                    cfg_i,
    input  mod_e                         mod_i,
    // bin products
    input  logic                         step_i,          // valid block in the bin-product register
    input  logic                         step_fft_i,      // copy of step_i for the transform
    input  logic                         epoch_i,         // its epoch
    input  coef_t      [          N-1:0] spec_x_i,        // its spectra, natural bin order
    input  coef_t      [          N-1:0] spec_y_i,
    input  logic       [   FD_EXP_W-1:0] spec_exp_x_i,
    input  logic       [   FD_EXP_W-1:0] spec_exp_y_i,
    input  eq_phase_e                    phase_i,         // phase in force
    output logic                         mark_o,
    // errors of marked blocks
    input  sym_t       [        EP4-1:0] err_x_i,
    input  sym_t       [        EP4-1:0] err_y_i,
    input  side_t                        err_side_i,
    input  logic       [            1:0] err_phase_i,
    // block statistics
    input  logic                         stat_empty_i,
    output logic                         stat_pop_o,
    // taps and sequence
    input  logic                         freeze_i,        // decision configuration
    input  logic       [   FD_EXP_W-1:0] mu_cma_shift_i,
    input  logic       [   FD_EXP_W-1:0] mu_dd_shift_i,
    input  logic       [   FD_EXP_W-1:0] mu_rde_shift_i,
    output logic                         load_o,
    output cfg_fdeq_t                    load_cfg_o,      // copy carried by the update
    output mod_e                         load_mod_o,
    output logic                         decide_o,
    output logic                         apply_o,
    input  eq_phase_e                    seq_phase_i,
    output logic                         acc_o,
    output logic       [FD_FILTER_W-1:0] acc_filter_o,
    output fd_filter_t                   acc_step_o,
    output logic                         read_o,
    output logic       [FD_FILTER_W-1:0] read_filter_o,
    input  fd_filter_t                   read_taps_i,
    output logic                         flip_update_o,
    output eq_phase_e                    flip_phase_o,
    input  logic                         change_own_i,
    input  logic                         change_other_i,
    // coefficient banks
    output logic                         bank_we_o,
    output logic       [FD_FILTER_W-1:0] bank_filter_o,
    output coef_t      [          N-1:0] bank_wdata_o,
    output logic                         bank_flip_o
);

  `include "svl_assert.svh"

  localparam int LOG2N = $clog2(N);
  localparam int SHIFT_W = 7;  // signed gradient shift r
  localparam int MUL_W = 2 * DATA_W;
  localparam int MUL_BINS = 8;  // bins behind one copy of the operand select
  localparam int MUL_GROUPS = N / MUL_BINS;
  localparam int Q_W = 19;  // gradient product before block floating point
  localparam int G_W = DATA_W + 1;  // conjugated transform output
  localparam int FIFO_W = 2 * N * $bits(coef_t) + 2 * FD_EXP_W;
  localparam int FIFO_AW = $clog2(FD_FIFO_DEPTH);
  localparam int ERR_PIPE = FD_ERR_FIRST + 3;
  localparam int FRAME_SHIFT = 4;  // errors enter the transform times 16
  localparam int STAGES = 6;  // updates in flight, marked to pass three
  localparam int U_MARK = 0;
  localparam int U_P1 = 3;
  localparam int U_P2 = 4;
  localparam int U_P3 = 5;
  localparam logic signed [15:0] MAX16 = 16'sd32767;
  localparam logic signed [15:0] MIN16 = -16'sd32768;

  typedef logic [N-1:0][1:0][DATA_W-1:0] frame_t;  // transform data, [1] real, [0] imaginary

  // STEPS AND ROUNDS
  logic [ FD_STEP_W-1:0] step_q;
  logic [ FD_SLOT_W-1:0] slot;
  logic [FD_ROUND_W-1:0] round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (step_i) begin
      step_q <= step_q + 1'b1;
    end
  end

  assign slot  = step_q[FD_SLOT_W-1:0];
  assign round = step_q[FD_STEP_W-1:FD_SLOT_W];

  function automatic logic at(logic [FD_SLOT_W-1:0] now, int first, int count);
    return now >= FD_SLOT_W'(first) && now < FD_SLOT_W'(first + count);
  endfunction

  // WORKING CONFIGURATION
  // The copy loads in the step of the first block of each epoch and goes with every update
  // marked from it. A commit waits until the previous epoch has reached the demapper, so cfg_i
  // belongs to this block however short its epoch, but may hold the next commit by pass two.
  logic      work_primed_q;
  logic      work_epoch_q;
  cfg_fdeq_t work_cfg_q;
  mod_e      work_mod_q;
  logic      work_load;
  cfg_fdeq_t work_cfg;  // after this step's load
  mod_e      work_mod;

  assign work_load = step_i && (!work_primed_q || epoch_i != work_epoch_q);
  assign work_cfg  = work_load ? cfg_i : work_cfg_q;
  assign work_mod  = work_load ? mod_i : work_mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_primed_q <= 1'b0;
      work_epoch_q  <= 1'b0;
      work_cfg_q    <= '0;
      work_mod_q    <= MOD_QPSK;
    end else if (work_load) begin
      work_primed_q <= 1'b1;
      work_epoch_q  <= epoch_i;
      work_cfg_q    <= cfg_i;
      work_mod_q    <= mod_i;
    end
  end

  // MARKING
  logic [           3:0] u_log2_q;
  logic [FD_ROUND_W-1:0] round_mask;
  logic                  hold_q;
  logic                  mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_log2_q <= 4'(FD_U_MIN_LOG2);
    end else if (step_i && slot == '0) begin
      if (work_cfg.u_log2 < 4'(FD_U_MIN_LOG2)) begin
        u_log2_q <= 4'(FD_U_MIN_LOG2);
      end else if (work_cfg.u_log2 > 4'(FD_U_MAX_LOG2)) begin
        u_log2_q <= 4'(FD_U_MAX_LOG2);
      end else begin
        u_log2_q <= work_cfg.u_log2;
      end
    end
  end

  assign round_mask = FD_ROUND_W'((1 << (u_log2_q - 4'(FD_U_MIN_LOG2))) - 1);
  assign mark = step_i && slot == FD_SLOT_W'(FD_S_MARK) && (round & round_mask) == '0 &&
      !hold_q && !restart_i;
  assign mark_o = mark;

  // UPDATES IN FLIGHT
  // One record per round from marking to pass three. Every change of the update epoch clears
  // the live bit of the older records, and the update whose own seed or restart made the change
  // keeps its own.
  fd_update_t [STAGES-1:0] update_q;
  logic                    refresh_req_q;
  logic                    refresh_q;  // pass three of this round runs without an update
  logic                    take_refresh;
  logic                    pass3;
  logic                    read_ok_q;  // pass three read every filter after the last change
  logic       [       2:0] writes_q;  // bank writes of this round
  logic                    change;
  logic                    round_end;
  logic                    flip;

  assign change = change_own_i || change_other_i;
  assign round_end = step_i && slot == FD_SLOT_W'(SLOT_FLIP);
  assign take_refresh = step_i && slot == '0 && refresh_req_q;
  assign pass3 = update_q[U_P3].live || refresh_q;
  assign flip = round_end && pass3 && writes_q == 3'd4;

  fd_update_t [STAGES-1:0] update_d;
  logic                    own_only;

  assign own_only = change_own_i && !change_other_i;

  always_comb begin
    update_d = update_q;

    // the update in pass two is dropped by a refresh or by freeze
    if (take_refresh || (step_i && slot == FD_SLOT_W'(1) && freeze_i)) begin
      update_d[U_P2].live = 1'b0;
    end

    if (change) begin
      for (int i = 0; i < STAGES; i++) begin
        if (!(own_only && i == U_P2)) begin
          update_d[i].live = 1'b0;
        end
      end
    end

    if (round_end) begin
      for (int i = STAGES - 1; i > 0; i--) begin
        update_d[i] = update_d[i-1];
      end
      update_d[U_MARK] = '0;
      update_d[U_P3].next = seq_phase_i;
    end

    if (mark) begin
      update_d[U_MARK] = '{
          valid: 1'b1,
          live: 1'b1,
          cfg: work_cfg,
          mod: work_mod,
          phase: phase_i,
          next: phase_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else if (restart_i) begin
      update_q <= '0;
    end else begin
      update_q <= update_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_req_q <= 1'b0;
      refresh_q     <= 1'b0;
      hold_q        <= 1'b0;
      read_ok_q     <= 1'b0;
      writes_q      <= '0;
    end else if (restart_i) begin
      refresh_req_q <= 1'b0;
      refresh_q     <= 1'b0;
      hold_q        <= 1'b0;
      read_ok_q     <= 1'b0;
      writes_q      <= '0;
    end else begin
      if (change_other_i) begin
        refresh_req_q <= 1'b1;
      end else if (take_refresh) begin
        refresh_req_q <= 1'b0;
      end

      if (take_refresh) begin
        refresh_q <= 1'b1;
      end else if (round_end) begin
        refresh_q <= 1'b0;
      end

      if (change) begin
        read_ok_q <= 1'b0;
      end else if (step_i && slot == FD_SLOT_W'(SLOT_TAPS)) begin
        read_ok_q <= pass3;
      end

      if (change) begin
        hold_q <= 1'b1;
      end else if (flip && read_ok_q) begin
        hold_q <= 1'b0;
      end

      if (round_end) begin
        writes_q <= '0;
      end else if (bank_we_o) begin
        writes_q <= writes_q + 1'b1;
      end
    end
  end

  // SPECTRUM FIFO
  logic  [ FIFO_AW-1:0] fifo_wr_q;
  logic  [ FIFO_AW-1:0] fifo_rd_q;
  logic  [ FIFO_AW-1:0] fifo_wr_d;
  logic  [ FIFO_AW-1:0] fifo_rd_d;
  logic  [   FIFO_AW:0] fifo_count_q;
  logic                 fifo_read;
  logic  [  FIFO_W-1:0] fifo_wdata;
  logic  [  FIFO_W-1:0] fifo_rdata;
  coef_t [       N-1:0] fifo_x;
  coef_t [       N-1:0] fifo_y;
  logic  [FD_EXP_W-1:0] fifo_exp_x;
  logic  [FD_EXP_W-1:0] fifo_exp_y;

  assign fifo_read = step_i && slot == FD_SLOT_W'(SLOT_FIFO) && update_q[U_P1].valid && !restart_i;
  assign fifo_wr_d = restart_i ? '0 : fifo_wr_q + FIFO_AW'(mark);
  assign fifo_rd_d = restart_i ? '0 : fifo_rd_q + FIFO_AW'(fifo_read);
  assign fifo_wdata = {spec_x_i, spec_y_i, spec_exp_x_i, spec_exp_y_i};
  assign {fifo_x, fifo_y, fifo_exp_x, fifo_exp_y} = fifo_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_wr_q <= fifo_wr_d;
      fifo_rd_q <= fifo_rd_d;
      fifo_count_q <= restart_i ? '0 :
          fifo_count_q + (FIFO_AW + 1)'(mark) - (FIFO_AW + 1)'(fifo_read);
    end
  end

  svl_ram_1r1w #(
      .DEPTH(FD_FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (mark),
      .next_waddr_i(fifo_wr_d),
      .wdata_i     (fifo_wdata),
      .re_i        (fifo_read),
      .next_raddr_i(fifo_rd_d),
      .rdata_o     (fifo_rdata)
  );

  // ERROR BUFFER
  // A cycle pipeline of marks gives the error cycles that belong to a marked block. Restart
  // clears it, so errors of blocks marked before the restart are never written.
  logic [ERR_PIPE-1:0] err_mark_q;
  logic                err_write;
  logic                err_full_q;  // four error cycles held, pass one not yet issued
  sym_t [       P-1:0] err_x_q;
  sym_t [       P-1:0] err_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_mark_q <= '0;
    end else if (restart_i) begin
      err_mark_q <= '0;
    end else begin
      err_mark_q <= {err_mark_q[ERR_PIPE-2:0], mark};
    end
  end

  assign err_write = err_side_i.valid && err_mark_q[FD_ERR_FIRST-1+int'(err_phase_i)];

  always_ff @(posedge clk_i) begin
    if (err_write) begin
      for (int i = 0; i < EP4; i++) begin
        err_x_q[int'(err_phase_i)*EP4+i] <= err_x_i[i];
        err_y_q[int'(err_phase_i)*EP4+i] <= err_y_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_full_q <= 1'b0;
    end else if (restart_i) begin
      err_full_q <= 1'b0;
    end else if (err_write && err_phase_i == 2'd3) begin
      err_full_q <= 1'b1;
    end else if (step_i && slot == FD_SLOT_W'(SLOT_ERR_Y) && update_q[U_P1].valid) begin
      err_full_q <= 1'b0;
    end
  end

  // TRANSFORM INPUT
  function automatic frame_t error_frame(sym_t [P-1:0] err);
    frame_t frame = '0;
    for (int j = 0; j < P; j++) begin
      frame[OVERLAP+2*j][1] = {err[j].re, FRAME_SHIFT'(0)};
      frame[OVERLAP+2*j][0] = {err[j].im, FRAME_SHIFT'(0)};
    end
    return frame;
  endfunction

  function automatic frame_t tap_frame(fd_filter_t taps);
    frame_t frame = '0;
    for (int m = 0; m < FD_TAPS; m++) begin
      frame[m][1] = taps[m].re;
      frame[m][0] = taps[m].im;
    end
    return frame;
  endfunction

  frame_t             fft_in;
  frame_t             fft_out;
  logic   [EXP_W-1:0] fft_exp;
  frame_t             q_q;  // conjugated gradient product of the filter issued next

  // The input select of each slot is registered a step ahead, because it drives every
  // point of the transform input.
  typedef enum logic [2:0] {
    IN_ZERO,
    IN_ERR_X,
    IN_ERR_Y,
    IN_PROD,
    IN_TAPS
  } input_e;

  function automatic input_e input_of(logic [FD_SLOT_W-1:0] now);
    if (now == FD_SLOT_W'(SLOT_ERR_X)) return IN_ERR_X;
    if (now == FD_SLOT_W'(SLOT_ERR_Y)) return IN_ERR_Y;
    if (at(now, SLOT_PROD, FD_FILTERS)) return IN_PROD;
    if (at(now, SLOT_TAPS, FD_FILTERS)) return IN_TAPS;
    return IN_ZERO;
  endfunction

  input_e input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q <= input_of('0);
    end else if (step_i) begin
      input_q <= input_of(slot + 1'b1);
    end
  end

  always_comb begin
    unique case (input_q)
      IN_ERR_X: fft_in = error_frame(err_x_q);
      IN_ERR_Y: fft_in = error_frame(err_y_q);
      IN_PROD:  fft_in = q_q;
      IN_TAPS:  fft_in = tap_frame(read_taps_i);
      default:  fft_in = '0;
    endcase
  end

  assign read_o = step_i && at(slot, SLOT_TAPS, FD_FILTERS) && pass3;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_filter_o <= FD_FILTER_W'(FD_ROUND - SLOT_TAPS);
    end else if (step_i) begin
      read_filter_o <= FD_FILTER_W'(slot + 1'b1 - FD_SLOT_W'(SLOT_TAPS));
    end
  end

  svl_fft #(
      .N      (N),
      .INVERSE(1'b0)
  ) u_fft (
      .clk_i (clk_i),
      .en_i  (step_fft_i),
      .data_i(fft_in),
      .exp_i ('0),
      .data_o(fft_out),
      .exp_o (fft_exp)
  );

  // transform output in natural bin order
  frame_t fft_nat;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      fft_nat[k] = fft_out[bitrev(k, LOG2N)];
    end
  end

  // PASS ONE
  frame_t                e_x_q;
  frame_t                e_y_q;
  logic   [FD_EXP_W-1:0] e_exp_x_q;
  logic   [FD_EXP_W-1:0] e_exp_y_q;

  always_ff @(posedge clk_i) begin
    if (step_i && update_q[U_P1].live) begin
      if (slot == FD_SLOT_W'(SLOT_E_X)) begin
        e_x_q     <= fft_nat;
        e_exp_x_q <= FD_EXP_W'(fft_exp);
      end
      if (slot == FD_SLOT_W'(SLOT_E_Y)) begin
        e_y_q     <= fft_nat;
        e_exp_y_q <= FD_EXP_W'(fft_exp);
      end
    end
  end

  // PASS TWO PRODUCTS
  // Filter f is multiplied in slot 31 + f of the round before, so its product is ready for
  // issue in slot 3 + f after the sum, the shift search and the shift.
  logic [FD_FILTER_W-1:0]                 mul_filter;
  logic [          N-1:0][3:0][MUL_W-1:0] prod;  // rr, ii, ir, ri, registered by groups
  logic [          N-1:0][1:0][  Q_W-1:0] sum_q;
  logic [          N-1:0][1:0][  Q_W-1:0] sum2_q;
  logic [            1:0]                 bfp_shift_q;
  logic [FD_FILTER_W-1:0]                 sum_filter_q;
  logic [FD_FILTER_W-1:0]                 bfp_filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_filter <= FD_FILTER_W'(FD_ROUND - SLOT_MUL);
    end else if (step_i) begin
      mul_filter <= FD_FILTER_W'(slot + 1'b1 - FD_SLOT_W'(SLOT_MUL));
    end
  end

  // Each group of bins has its own copy of the operand select, because one register would
  // drive every operand multiplexer ahead of the multipliers. The attribute stops synthesis
  // from merging the copies.
  for (genvar g = 0; g < MUL_GROUPS; g++) begin : g_mul
    (* keep *) logic [FD_FILTER_W-1:0] select_q;
    logic [MUL_BINS-1:0][3:0][MUL_W-1:0] group_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        select_q <= FD_FILTER_W'(FD_ROUND - SLOT_MUL);
      end else if (step_i) begin
        select_q <= FD_FILTER_W'(slot + 1'b1 - FD_SLOT_W'(SLOT_MUL));
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        for (int b = 0; b < MUL_BINS; b++) begin
          logic signed [DATA_W-1:0] er;
          logic signed [DATA_W-1:0] ei;
          logic signed [DATA_W-1:0] xr;
          logic signed [DATA_W-1:0] xi;
          int k;
          k  = g * MUL_BINS + b;
          er = select_q[1] ? e_y_q[k][1] : e_x_q[k][1];
          ei = select_q[1] ? e_y_q[k][0] : e_x_q[k][0];
          xr = select_q[0] ? fifo_y[k].re : fifo_x[k].re;
          xi = select_q[0] ? fifo_y[k].im : fifo_x[k].im;
          group_q[b][0] <= MUL_W'(er * xr);
          group_q[b][1] <= MUL_W'(ei * xi);
          group_q[b][2] <= MUL_W'(ei * xr);
          group_q[b][3] <= MUL_W'(er * xi);
        end
      end
    end

    assign prod[g*MUL_BINS+:MUL_BINS] = group_q;

    `SVL_ASSERT(a_select_copy, select_q == mul_filter, clk_i, rst_ni)
  end

  localparam int PSUM_W = MUL_W + 1;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      for (int k = 0; k < N; k++) begin
        logic signed [PSUM_W-1:0] re;
        logic signed [PSUM_W-1:0] im;
        re = PSUM_W'($signed(prod[k][0])) + PSUM_W'($signed(prod[k][1])) + PSUM_W'(1 << 14);
        im = PSUM_W'($signed(prod[k][2])) - PSUM_W'($signed(prod[k][3])) + PSUM_W'(1 << 14);
        sum_q[k][1] <= Q_W'(re >>> 15);
        sum_q[k][0] <= Q_W'(im >>> 15);
      end
      sum_filter_q <= FD_FILTER_W'(slot);
    end
  end

  // block floating point of the product: search
  function automatic logic [2:0] overflow(logic [Q_W-1:0] value);
    logic [2:0] result;
    for (int j = 0; j < 3; j++) begin
      logic [Q_W-1:0] upper;
      upper = value >> (DATA_W - 1 + j);
      result[j] = !((upper == '0) || (upper == ({Q_W{1'b1}} >> (DATA_W - 1 + j))));
    end
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      logic [2:0] over;
      over = '0;
      for (int k = 0; k < N; k++) begin
        over |= overflow(sum_q[k][1]) | overflow(sum_q[k][0]);
      end
      bfp_shift_q  <= 2'(over[0]) + 2'(over[1]) + 2'(over[2]);
      sum2_q       <= sum_q;
      bfp_filter_q <= sum_filter_q;
    end
  end

  // block floating point of the product: shift, round, saturate and conjugate
  function automatic logic signed [DATA_W-1:0] shift_sat(logic [Q_W-1:0] value, logic [1:0] shift);
    logic signed [Q_W:0] wide;
    logic signed [Q_W:0] rounded;
    wide = (Q_W + 1)'($signed(value));
    unique case (shift)
      2'd0: rounded = wide;
      2'd1: rounded = (wide + 1) >>> 1;
      2'd2: rounded = (wide + 2) >>> 2;
      default: rounded = (wide + 4) >>> 3;
    endcase
    if (rounded > (Q_W + 1)'(MAX16)) return MAX16;
    if (rounded < (Q_W + 1)'(MIN16)) return MIN16;
    return rounded[DATA_W-1:0];
  endfunction

  function automatic logic signed [DATA_W-1:0] neg_sat16(logic signed [DATA_W-1:0] value);
    return (value == MIN16) ? MAX16 : -value;
  endfunction

  logic [FD_FILTERS-1:0][SHIFT_W-1:0] shift_base_q;  // r before the exponent of the gradient
  logic [  FD_EXP_W-1:0]              mu_shift;

  always_comb begin
    unique case (update_q[U_P2].phase)
      PH_DD:   mu_shift = mu_dd_shift_i;
      PH_RDE:  mu_shift = mu_rde_shift_i;
      default: mu_shift = mu_cma_shift_i;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      for (int k = 0; k < N; k++) begin
        q_q[k][1] <= shift_sat(sum2_q[k][1], bfp_shift_q);
        q_q[k][0] <= neg_sat16(shift_sat(sum2_q[k][0], bfp_shift_q));
      end
      if (at(slot, SLOT_PROD - 1, FD_FILTERS)) begin
        shift_base_q[bfp_filter_q] <= SHIFT_W'(mu_shift) + SHIFT_W'(LOG2N - 3) -
            SHIFT_W'(bfp_filter_q[1] ? e_exp_y_q : e_exp_x_q) -
            SHIFT_W'(bfp_filter_q[0] ? fifo_exp_y : fifo_exp_x) - SHIFT_W'(bfp_shift_q);
      end
    end
  end

  // GRADIENT SCALING
  // g is the conjugate of the transform output. A right shift is rounded and a left shift
  // saturates, and shifts beyond 17 give zero or saturation whatever the value.
  function automatic logic signed [TAP_W-1:0] scale(logic signed [G_W-1:0] g,
                                                    logic signed [SHIFT_W-1:0] r);
    logic signed [G_W:0] right;
    logic signed [G_W+17:0] left;
    if (r >= 0) begin
      if (r > SHIFT_W'(G_W)) return '0;
      right = (r == 0) ? (G_W + 1)'(g) : (((G_W + 1)'(g) >>> (r - 1)) + 1) >>> 1;
      if (right > (G_W + 1)'(MAX16)) return MAX16;
      return right[TAP_W-1:0];
    end
    if (r < -SHIFT_W'(17)) begin
      return (g == '0) ? '0 : (g < 0) ? MIN16 : MAX16;
    end
    left = (G_W + 18)'(g) <<< (-r);
    if (left > (G_W + 18)'(MAX16)) return MAX16;
    if (left < (G_W + 18)'(MIN16)) return MIN16;
    return left[TAP_W-1:0];
  endfunction

  fd_filter_t                acc_step_q;
  logic        [SHIFT_W-1:0] scale_base_q;  // r before e_g of the filter scaled next
  logic signed [SHIFT_W-1:0] shift_r;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      scale_base_q <= shift_base_q[FD_FILTER_W'(slot+1'b1-FD_SLOT_W'(SLOT_SCALE))];
    end
  end

  assign shift_r = $signed(scale_base_q) - $signed(SHIFT_W'(fft_exp));

  always_ff @(posedge clk_i) begin
    if (step_i && at(slot, SLOT_SCALE, FD_FILTERS)) begin
      for (int m = 0; m < FD_TAPS; m++) begin
        acc_step_q[m].re <= scale(G_W'($signed(fft_nat[m][1])), shift_r);
        acc_step_q[m].im <= scale(-G_W'($signed(fft_nat[m][0])), shift_r);
      end
    end
  end

  // PASS TWO TO THE TAPS
  logic adapt_y;  // Y filters adapt outside the X-only phase
  logic decided_q;

  assign adapt_y = update_q[U_P2].phase != PH_CMA_X;
  assign acc_filter_o = FD_FILTER_W'(slot - FD_SLOT_W'(SLOT_ACC));
  assign acc_o = step_i && at(
      slot, SLOT_ACC, FD_FILTERS
  ) && update_q[U_P2].live && (adapt_y || !acc_filter_o[1]);
  assign acc_step_o = acc_step_q;

  assign load_o = step_i && slot == '0 && update_q[U_P2].live && !refresh_req_q;
  assign load_cfg_o = update_q[U_P2].cfg;
  assign load_mod_o = update_q[U_P2].mod;
  assign decide_o = step_i && slot == FD_SLOT_W'(SLOT_DECIDE) && update_q[U_P2].live;
  assign stat_pop_o = step_i && slot == FD_SLOT_W'(SLOT_DECIDE) && update_q[U_P2].valid;
  assign apply_o = step_i && slot == FD_SLOT_W'(SLOT_SEED) && decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
    end else if (restart_i) begin
      decided_q <= 1'b0;
    end else if (decide_o) begin
      decided_q <= 1'b1;
    end else if (apply_o) begin
      decided_q <= 1'b0;
    end
  end

  // PASS THREE TO THE BANKS
  function automatic logic signed [DATA_W-1:0] expand(logic signed [DATA_W-1:0] value,
                                                      logic [EXP_W-1:0] exponent);
    logic signed [DATA_W+15:0] wide;
    wide = (DATA_W + 16)'(value) <<< exponent;
    if (wide > (DATA_W + 16)'(MAX16)) return MAX16;
    if (wide < (DATA_W + 16)'(MIN16)) return MIN16;
    return wide[DATA_W-1:0];
  endfunction

  coef_t [N-1:0] bank_word_q;

  always_ff @(posedge clk_i) begin
    if (step_i && at(slot, SLOT_CONVERT, FD_FILTERS)) begin
      for (int k = 0; k < N; k++) begin
        bank_word_q[k].re <= expand(fft_nat[k][1], fft_exp);
        bank_word_q[k].im <= expand(fft_nat[k][0], fft_exp);
      end
    end
  end

  assign bank_we_o     = step_i && at(slot, SLOT_WRITE, FD_FILTERS) && pass3 && !restart_i;
  assign bank_filter_o = FD_FILTER_W'(slot - FD_SLOT_W'(SLOT_WRITE));
  assign bank_wdata_o  = bank_word_q;
  assign bank_flip_o   = flip && !restart_i;
  assign flip_update_o = update_q[U_P3].live;
  assign flip_phase_o  = update_q[U_P3].next;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic issue1;
  logic issue2;
  logic issue3;
  logic [ERR_PIPE-1:0] mark_all_q;  // every mark, restart or not
  logic [ERR_PIPE-1:0] mark_epoch_q;
  logic [ERR_PIPE-1:0] settled_q;  // cycles since reset fill the mark pipeline

  assign issue1 = at(slot, SLOT_ERR_X, 2) && update_q[U_P1].live;
  assign issue2 = at(slot, SLOT_PROD, FD_FILTERS) && update_q[U_P2].live;
  assign issue3 = at(slot, SLOT_TAPS, FD_FILTERS) && pass3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_all_q   <= '0;
      mark_epoch_q <= '0;
      settled_q    <= '0;
    end else begin
      settled_q    <= {settled_q[ERR_PIPE-2:0], 1'b1};
      mark_all_q   <= {mark_all_q[ERR_PIPE-2:0], mark};
      mark_epoch_q <= {mark_epoch_q[ERR_PIPE-2:0], epoch_i};
    end
  end
`endif

  `SVL_ASSERT(a_read_select, read_filter_o == FD_FILTER_W'(slot - FD_SLOT_W'(SLOT_TAPS)), clk_i,
              rst_ni)
  `SVL_ASSERT(a_input_select, input_q == input_of(slot), clk_i, rst_ni)
  `SVL_ASSERT(a_mul_select, mul_filter == FD_FILTER_W'(slot - FD_SLOT_W'(SLOT_MUL)), clk_i, rst_ni)
  `SVL_ASSERT(a_one_pass_per_slot, !step_i || 32'(issue1) + 32'(issue2) + 32'(issue3) <= 1, clk_i,
              rst_ni)
  `SVL_ASSERT(a_fifo_no_overflow, !(mark && fifo_count_q == (FIFO_AW + 1)'(FD_FIFO_DEPTH)), clk_i,
              rst_ni)
  `SVL_ASSERT(a_fifo_no_underflow, !(fifo_read && fifo_count_q == '0), clk_i, rst_ni)
  `SVL_ASSERT(a_stat_no_underflow, !(stat_pop_o && stat_empty_i), clk_i, rst_ni)
  `SVL_ASSERT(a_flip_after_four_writes,
              !bank_flip_o || (slot == FD_SLOT_W'(SLOT_FLIP) && writes_q == 3'd4), clk_i, rst_ni)
  `SVL_ASSERT(a_no_mark_held, !(mark && hold_q), clk_i, rst_ni)
  // Errors of blocks marked before a reset of this unit alone are ignored, and not checked.
  `SVL_ASSERT(
      a_err_pairs_mark,
      !(err_side_i.valid && settled_q[ERR_PIPE-1]) || mark_all_q[FD_ERR_FIRST-1+int'(err_phase_i)],
      clk_i, rst_ni)
  `SVL_ASSERT(a_err_returns, !mark_all_q[FD_ERR_FIRST-1] || (err_side_i.valid && err_phase_i == '0),
              clk_i, rst_ni)
  `SVL_ASSERT(
      a_err_epoch,
      !(err_side_i.valid && settled_q[ERR_PIPE-1]) || err_side_i.epoch == mark_epoch_q[FD_ERR_FIRST-1+int'(err_phase_i)],
      clk_i, rst_ni)
  `SVL_ASSERT(a_err_buffer_free, !(err_write && err_phase_i == '0 && err_full_q), clk_i, rst_ni)
  `SVL_ASSERT_INIT(
      a_schedule,
      FD_D_E == 71 && FD_S_MARK == 25 && SLOT_WRITE + FD_FILTERS <= SLOT_FLIP && SLOT_SEED < FD_ROUND && EXP_W == FD_EXP_W)

endmodule
