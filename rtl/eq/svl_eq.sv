// 2x2 adaptive T/2 equalizer with block-averaged delayed gradient.
module svl_eq
  import svl_pkg::*;
  import svl_eq_pkg::*;
#(
    parameter  int P   = 32,
    localparam int EP  = 2 * P,
    localparam int EP4 = P / 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  restart_i,
    input  cfg_eq_t               cfg_i,
    input  mod_e                  mod_i,
    input  smp_t        [ EP-1:0] x_i,
    input  smp_t        [ EP-1:0] y_i,
    input  side_t                 side_i,
    output sym_t        [  P-1:0] x_o,
    output sym_t        [  P-1:0] y_o,
    output sym_side_t             side_o,
    input  sym_t        [EP4-1:0] err_x_i,
    input  sym_t        [EP4-1:0] err_y_i,
    input  side_t                 err_side_i,
    input  logic        [    1:0] err_phase_i,
    output logic signed [   15:0] centroid_o,
    output logic                  centroid_valid_o,
    output logic signed [   15:0] centroid_y_o,
    output logic                  centroid_joint_o,
    input  logic                  tap_snap_i,
    input  logic        [    5:0] tap_addr_i,
    output logic        [   31:0] tap_rdata_o,
    output stat_eq_t              stat_o
);

  `include "svl_assert.svh"

  localparam int WIN = EP + HIST;
  localparam int DL_W = 2 * WIN * $bits(smp8_t);
  localparam int DL_AW = $clog2(DL_DEPTH);
  // The word of a block is written one cycle after it arrives and read DL_DELAY - 1 cycles later.
  localparam int DL_READ_AHEAD = DL_DEPTH - (DL_DELAY - 1);
  localparam int FIR_SYMS = 16;  // symbols of one filter lane group
  localparam int FIR_GROUPS = P / FIR_SYMS;
  localparam int FIR_WIN = 2 * FIR_SYMS + HIST;
  localparam int OUT_PIPE = LAT_EQ - FIR_LAT;
  localparam int SIDE_PIPE = LAT_EQ - 2;

  function automatic logic [7:0] to8(logic [SMP_W-1:0] v);
    logic signed [SMP_W-2:0] value;
    value = (SMP_W - 1)'(((SMP_W + 1)'($signed(v)) + (SMP_W + 1)'(2)) >>> 2);
    return (value > 127) ? 8'd127 : value[7:0];
  endfunction

  // INPUT WINDOW
  logic  [SEQ_W-1:0] in_seq;
  logic  [SEQ_W-1:0] seq1_q;
  smp_t  [ HIST-1:0] hist_x_q;
  smp_t  [ HIST-1:0] hist_y_q;
  smp_t  [  WIN-1:0] win_x_q;
  smp_t  [  WIN-1:0] win_y_q;
  side_t             side1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_x_q <= '0;
      hist_y_q <= '0;
      side1_q  <= '0;
    end else begin
      if (side_i.valid) begin
        hist_x_q <= x_i[EP-1-:HIST];
        hist_y_q <= y_i[EP-1-:HIST];
      end
      side1_q <= side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    win_x_q <= {x_i, hist_x_q};
    win_y_q <= {y_i, hist_y_q};
    seq1_q  <= in_seq;
  end

  // FILTER-SIDE MODULATION
  // Only the dispersion ring needs it. A block of a new epoch loads it and already uses it.
  logic mod_primed_q;
  logic mod_epoch_q;
  mod_e mod_q;
  mod_e mod_block;
  logic mod_load;
  mod_e [FIR_LAT-1:0] mod_pipe_q;

  assign mod_load  = side_i.valid && (!mod_primed_q || side_i.epoch != mod_epoch_q);
  assign mod_block = mod_load ? mod_i : mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_primed_q <= 1'b0;
      mod_epoch_q  <= 1'b0;
      mod_q        <= MOD_QPSK;
    end else if (mod_load) begin
      mod_primed_q <= 1'b1;
      mod_epoch_q  <= side_i.epoch;
      mod_q        <= mod_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mod_pipe_q <= {mod_pipe_q[FIR_LAT-2:0], mod_block};
  end

  // FILTERS
  tap_bank_t         tap;
  eq_phase_e         phase;
  logic              gen;
  sym_t      [P-1:0] fir_x;
  sym_t      [P-1:0] fir_y;

  // Each butterfly output is filtered in lane groups of FIR_SYMS symbols. A group reads
  // its own slice of the window, 2 * FIR_SYMS + HIST samples wide.
  for (genvar g = 0; g < FIR_GROUPS; g++) begin : g_fir
    svl_eq_fir #(
        .SYMS(FIR_SYMS)
    ) u_fir_x (
        .clk_i  (clk_i),
        .a_i    (win_x_q[2*FIR_SYMS*g+:FIR_WIN]),
        .b_i    (win_y_q[2*FIR_SYMS*g+:FIR_WIN]),
        .tap_a_i(tap[F_XX]),
        .tap_b_i(tap[F_XY]),
        .y_o    (fir_x[FIR_SYMS*g+:FIR_SYMS])
    );

    svl_eq_fir #(
        .SYMS(FIR_SYMS)
    ) u_fir_y (
        .clk_i  (clk_i),
        .a_i    (win_x_q[2*FIR_SYMS*g+:FIR_WIN]),
        .b_i    (win_y_q[2*FIR_SYMS*g+:FIR_WIN]),
        .tap_a_i(tap[F_YX]),
        .tap_b_i(tap[F_YY]),
        .y_o    (fir_y[FIR_SYMS*g+:FIR_SYMS])
    );
  end

  svl_pipe #(
      .WIDTH(2 * P * $bits(sym_t)),
      .DEPTH(OUT_PIPE)
  ) u_out_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({fir_y, fir_x}),
      .q_o   ({y_o, x_o})
  );

  // BLOCK STATISTICS
  blk_stat_t stat_acc;  // at the accumulation with the error of its block

  svl_eq_stat #(
      .P(P)
  ) u_stat (
      .clk_i (clk_i),
      .x_i   (fir_x),
      .y_i   (fir_y),
      .mod_i (mod_pipe_q[FIR_LAT-1]),
      .stat_o(stat_acc)
  );

  // OUTPUT SIDEBAND
  // Mode and usable come from the phase whose taps filter the block.
  sym_side_t side2_q;
  err_mode_e phase_mode;

  always_comb begin
    unique case (phase)
      PH_DD:   phase_mode = ERR_DD;
      PH_RDE:  phase_mode = ERR_RDE;
      default: phase_mode = ERR_CMA;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side2_q <= '{valid: 1'b0, epoch: 1'b0, mode: ERR_NONE, usable: 1'b0, mark: 1'b0};
    end else begin
      side2_q.valid  <= side1_q.valid;
      side2_q.epoch  <= side1_q.epoch;
      side2_q.mode   <= side1_q.valid ? phase_mode : ERR_NONE;
      side2_q.usable <= phase != PH_CMA_X;
      side2_q.mark   <= 1'b0;
    end
  end

  svl_pipe #(
      .WIDTH($bits(sym_side_t)),
      .DEPTH(SIDE_PIPE),
      .RESET(1'b1)
  ) u_side_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side2_q),
      .q_o   (side_o)
  );

  // GRADIENT DELAY LINE
  logic  [DL_AW-1:0] wr_addr_q;
  logic  [DL_AW-1:0] wr_addr_d;
  smp8_t [  WIN-1:0] dl_x_in;
  smp8_t [  WIN-1:0] dl_y_in;
  smp8_t [  WIN-1:0] dl_x;
  smp8_t [  WIN-1:0] dl_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else begin
      wr_addr_q <= wr_addr_d;
    end
  end

  // The RAM takes its addresses a cycle ahead. Its read address is 0 rather than
  // DL_READ_AHEAD in the first cycle after reset, which only moves a read of a word that
  // no live tag will claim.
  assign wr_addr_d = wr_addr_q + 1'b1;

  always_comb begin
    for (int n = 0; n < WIN; n++) begin
      dl_x_in[n] = '{re: to8(win_x_q[n].re), im: to8(win_x_q[n].im)};
      dl_y_in[n] = '{re: to8(win_y_q[n].re), im: to8(win_y_q[n].im)};
    end
  end

  svl_ram_1r1w #(
      .DEPTH(DL_DEPTH),
      .WIDTH(DL_W)
  ) u_delay_line (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (1'b1),
      .next_waddr_i(wr_addr_d),
      .wdata_i     ({dl_y_in, dl_x_in}),
      .re_i        (1'b1),
      .next_raddr_i(wr_addr_d + DL_AW'(DL_READ_AHEAD)),
      .rdata_o     ({dl_y, dl_x})
  );

  // BLOCK TAGS
  // Restart clears every live bit, so no block from before it reaches the taps.
  eq_tag_t [DL_TAG_DEPTH-1:0] tag_q;
  logic    [DL_TAG_DEPTH-1:0] live_q;

  always_ff @(posedge clk_i) begin
    tag_q <= {
      tag_q[DL_TAG_DEPTH-2:0], eq_tag_t'{side1_q.valid, side1_q.epoch, phase, gen, seq1_q}
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (restart_i) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[DL_TAG_DEPTH-2:0], 1'b1};
    end
  end

  // ERROR RETURN
  sym_t  [EP4-1:0] err_x_q;
  sym_t  [EP4-1:0] err_y_q;
  logic  [    1:0] err_phase_q;
  side_t           err_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_side_q <= '0;
    end else begin
      err_side_q <= err_side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    err_x_q     <= err_x_i;
    err_y_q     <= err_y_i;
    err_phase_q <= err_phase_i;
  end

  // GRADIENTS
  grad_t [FILTERS-1:0][EQ_TAPS-1:0] grad;

  svl_eq_grad #(
      .P(P)
  ) u_grad_x (
      .clk_i   (clk_i),
      .a_i     (dl_x),
      .b_i     (dl_y),
      .err_i   (err_x_q),
      .phase_i (err_phase_q),
      .grad_a_o(grad[F_XX]),
      .grad_b_o(grad[F_XY])
  );

  svl_eq_grad #(
      .P(P)
  ) u_grad_y (
      .clk_i   (clk_i),
      .a_i     (dl_x),
      .b_i     (dl_y),
      .err_i   (err_y_q),
      .phase_i (err_phase_q),
      .grad_a_o(grad[F_YX]),
      .grad_b_o(grad[F_YY])
  );

  // Sideband and tag follow the gradient pipeline to the accumulation stage.
  side_t   [CTL_PIPE-1:0] ctl_side_q;
  eq_tag_t [CTL_PIPE-1:0] ctl_tag_q;
  logic    [CTL_PIPE-1:0] ctl_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_side_q <= '0;
      ctl_tag_q  <= '0;
      ctl_live_q <= '0;
    end else begin
      ctl_side_q <= {ctl_side_q[CTL_PIPE-2:0], err_side_q};
      ctl_tag_q  <= {ctl_tag_q[CTL_PIPE-2:0], tag_q[DL_TAG_DEPTH-1]};
      ctl_live_q <= restart_i ? '0 : {ctl_live_q[CTL_PIPE-2:0], live_q[DL_TAG_DEPTH-1]};
    end
  end

  // ADAPTATION
  logic signed [15:0] centroid;
  logic               tap_load;

  svl_eq_adapt u_adapt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .restart_i (restart_i),
      .cfg_i     (cfg_i),
      .mod_i     (mod_i),
      .in_valid_i(side_i.valid),
      .in_seq_o  (in_seq),
      .err_side_i(ctl_side_q[CTL_PIPE-1]),
      .live_i    (ctl_live_q[CTL_PIPE-1]),
      .tag_i     (ctl_tag_q[CTL_PIPE-1]),
      .grad_i    (grad),
      .blk_stat_i(stat_acc),
      .centroid_i(centroid),
      .tap_o     (tap),
      .phase_o   (phase),
      .gen_o     (gen),
      .tap_load_o(tap_load),
      .stat_o    (stat_o)
  );

  // TAP CENTROID
  svl_eq_centroid u_centroid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .restart_i (restart_i),
      .tap_i     ({tap[F_XY], tap[F_XX]}),
      .load_i    (tap_load),
      .centroid_o(centroid),
      .valid_o   (centroid_valid_o)
  );

  assign centroid_o = centroid;

  // Y-output centroid and the phase of the set behind both, changing with centroid_o
  localparam int CENT_LOAD_AT = 5;

  logic centroid_y_valid;
  logic [CENT_LOAD_AT-1:0] joint_load_q, joint_q;

  svl_eq_centroid u_centroid_y (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .restart_i (restart_i),
      .tap_i     ({tap[F_YY], tap[F_YX]}),
      .load_i    (tap_load),
      .centroid_o(centroid_y_o),
      .valid_o   (centroid_y_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joint_load_q     <= '0;
      joint_q          <= '0;
      centroid_joint_o <= 1'b0;
    end else if (restart_i) begin
      joint_load_q     <= '0;
      joint_q          <= '0;
      centroid_joint_o <= 1'b0;
    end else begin
      joint_load_q <= {joint_load_q[CENT_LOAD_AT-2:0], tap_load};
      joint_q      <= {joint_q[CENT_LOAD_AT-2:0], phase != PH_CMA_X};
      if (joint_load_q[CENT_LOAD_AT-1]) begin
        centroid_joint_o <= joint_q[CENT_LOAD_AT-1];
      end
    end
  end

  // TAP SNAPSHOT AND READBACK
  localparam int WORDS = FILTERS * EQ_TAPS;

  tap_t [WORDS-1:0] snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q      <= '0;
      tap_rdata_o <= '0;
    end else begin
      if (tap_snap_i) snap_q <= tap;
      tap_rdata_o <= (32'(tap_addr_i) < WORDS) ? snap_q[tap_addr_i] : '0;
    end
  end

  `SVL_ASSERT_INIT(a_delay_fits, DL_DELAY - 1 < DL_DEPTH && P % 4 == 0)
  `SVL_ASSERT_INIT(a_fir_groups, P % FIR_SYMS == 0)
  `SVL_ASSERT(a_err_valid_pairs,
              !live_q[DL_TAG_DEPTH-1] || err_side_q.valid == tag_q[DL_TAG_DEPTH-1].valid, clk_i,
              rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o.valid, clk_i, rst_ni)
  `SVL_ASSERT(a_centroid_pair, centroid_y_valid == centroid_valid_o, clk_i, rst_ni)

endmodule
