// Carrier phase recovery of both polarizations: V&V, parallel DPLL, rotation and equalizer error.
module svl_cpr
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter  int P     = 32,
    parameter  int EQ_FD = 0,     // errors of marked blocks only, all P lanes
    localparam int EP4   = P / 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    restart_i,
    input  logic      [        1:0] pilot_lock_i,
    input  cfg_cpr_t                cfg_i,
    input  mod_e                    mod_i,
    input  sym_t      [      P-1:0] x_i,
    input  sym_t      [      P-1:0] y_i,
    input  sym_side_t               side_i,
    input  logic      [PHASE_W-1:0] foe_ph0_i,
    input  logic      [PHASE_W-1:0] foe_dw_i,
    output sym_t      [      P-1:0] x_o,
    output sym_t      [      P-1:0] y_o,
    output sym_side_t               side_o,
    output sym_t      [    EP4-1:0] err_x_o,
    output sym_t      [    EP4-1:0] err_y_o,
    output side_t                   err_side_o,
    output logic      [        1:0] err_phase_o,
    output stat_cpr_t               stat_o
);

  `include "svl_assert.svh"

  // WORKING CONFIGURATION
  cfg_cpr_t work_cfg_q;
  mod_e     work_mod_q;
  logic     work_epoch_q;
  logic     work_loaded_q;
  logic     load;
  cfg_cpr_t cfg;
  mod_e     modulation;

  assign load = side_i.valid && (!work_loaded_q || side_i.epoch != work_epoch_q);
  assign cfg = load ? cfg_i : work_cfg_q;
  assign modulation = load ? mod_i : work_mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_cfg_q <= '0;
      work_mod_q <= MOD_QPSK;
      work_epoch_q <= 1'b0;
      work_loaded_q <= 1'b0;
    end else if (load) begin
      work_cfg_q <= cfg_i;
      work_mod_q <= mod_i;
      work_epoch_q <= side_i.epoch;
      work_loaded_q <= 1'b1;
    end
  end

  // BLOCK NUMBERING
  // A restart marks the next valid block as block 0, so every loop restarts
  // at the same block boundary whatever its depth in the pipeline.
  logic       restart_pending_q;
  logic [1:0] block_count_q;
  logic [3:0] block_age_q;
  logic       first;

  assign first = side_i.valid && restart_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b1;
      block_count_q <= '0;
      block_age_q <= '0;
    end else begin
      if (restart_i) restart_pending_q <= 1'b1;
      else if (side_i.valid) restart_pending_q <= 1'b0;
      if (side_i.valid) begin
        block_count_q <= (first ? 2'd0 : block_count_q) + 2'd1;
        if (first) block_age_q <= 4'd1;
        else if (block_age_q != 4'hf) block_age_q <= block_age_q + 4'd1;
      end
    end
  end

  // DPLL CLEAR AND RE-ARM
  // A no-lock clear or a pilot-loss re-arm marks the next valid block to
  // enter. A clear is dropped when a restart has already marked a later block
  // than the one that expired, because that block clears the DPLL anyway.
  logic [1:0] nolock;
  logic [1:0] clear;
  logic [1:0] clear_wait_q;
  logic [1:0] pilot_loss;
  logic [1:0] pilot_lock_q;
  logic [1:0] pilot_fall_q;
  logic [1:0] loss_wait_q;
  logic [1:0][3:0] loop_age_q;
  logic started;

  cpr_tag_t [TAGS-1:0] tag;

  always_comb begin
    started = restart_pending_q;
    for (int s = 1; s <= ST_AID; s++) begin
      started |= tag[s].side.valid && tag[s].first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_lock_q <= '0;
      pilot_fall_q <= '0;
    end else begin
      pilot_lock_q <= pilot_lock_i;
      pilot_fall_q <= pilot_lock_q & ~pilot_lock_i;
    end
  end

  for (genvar pol = 0; pol < 2; pol++) begin : g_clear
    logic clear_due;
    logic loss_due;

    assign clear_due = (nolock[pol] && !started) || clear_wait_q[pol];
    assign loss_due = pilot_fall_q[pol] || loss_wait_q[pol];
    assign clear[pol] = side_i.valid && clear_due;
    assign pilot_loss[pol] = side_i.valid && loss_due;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_wait_q[pol] <= 1'b0;
        loss_wait_q[pol]  <= 1'b0;
        loop_age_q[pol]   <= '0;
      end else begin
        clear_wait_q[pol] <= clear_due && !side_i.valid && !restart_i;
        loss_wait_q[pol]  <= loss_due && !side_i.valid;
        if (side_i.valid) begin
          if (first || clear[pol]) loop_age_q[pol] <= 4'd1;
          else if (loop_age_q[pol] != 4'hf) loop_age_q[pol] <= loop_age_q[pol] + 4'd1;
        end
      end
    end
  end

  // TAG PIPELINE
  cpr_tag_t tag_in;
  cpr_tag_t [TAGS-1:1] tag_q;

  always_comb begin
    tag_in.side = side_i;
    tag_in.modulation = modulation;
    tag_in.phase = first ? 2'd0 : block_count_q;
    tag_in.first = first;
    tag_in.age = first ? 4'd0 : block_age_q;
    tag_in.vv_en = cfg.vv_en;
    tag_in.vv_n = (cfg.vv_n > 5'(VV_HALF_MAX)) ? 5'(VV_HALF_MAX) : cfg.vv_n;
    tag_in.dpll_en = cfg.dpll_en;
    tag_in.kp_shift = cfg.kp_shift;
    tag_in.ki_shift = cfg.ki_shift;
    tag_in.l2 = cfg.l2;
    tag_in.aid_en = cfg.aid_en;
    tag_in.aid_shift = cfg.aid_shift;
    tag_in.aid_count = cfg.aid_count;
    tag_in.aid_thresh = cfg.aid_thresh;
    tag_in.nolock_blocks = cfg.nolock_blocks;
    tag_in.reopen_thresh = cfg.reopen_thresh;
    tag_in.reopen_shift = cfg.reopen_shift;
    tag_in.reopen_count = cfg.reopen_count;
    tag_in.clear = clear;
    tag_in.pilot_loss = pilot_loss;
    tag_in.rearm = 1'b0;
    for (int pol = 0; pol < 2; pol++) begin
      tag_in.loop_age[pol] = (first || clear[pol]) ? 4'd0 : loop_age_q[pol];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TAGS-2:1], tag_in};
    end
  end

  assign tag = {tag_q, tag_in};

  // The sub-modules read no tag before ST_IN, and their ports are timed as
  // leaving registers, so the combinational head of the pipeline stays here.
  cpr_tag_t [TAGS-1:0] part_tag;

  assign part_tag = {tag_q, cpr_tag_t'('0)};

  // ERROR LANE TAGS
  cpr_err_tag_t [TAGS-1:0] err_tag;

  if (EQ_FD == 0) begin : g_err_block
    always_comb begin
      for (int s = 0; s < TAGS; s++) begin
        err_tag[s].valid = tag[s].side.valid;
        err_tag[s].epoch = tag[s].side.epoch;
        err_tag[s].mode = tag[s].side.mode;
        err_tag[s].modulation = tag[s].modulation;
        err_tag[s].phase = tag[s].phase;
      end
    end
  end else begin : g_err_mark
    // A marked block and the three cycles behind it each take one quarter of
    // its lanes. Marked blocks are at least four cycles apart.
    cpr_err_tag_t [2:0] mark_q;  // marked block of the previous three cycles
    cpr_err_tag_t mark_in;
    cpr_err_tag_t err_tag_in;
    cpr_err_tag_t [TAGS-1:1] err_tag_q;

    always_comb begin
      mark_in.valid = side_i.valid && side_i.mark;
      mark_in.epoch = side_i.epoch;
      mark_in.mode = side_i.mode;
      mark_in.modulation = modulation;
      mark_in.phase = 2'd0;
      err_tag_in = mark_in;
      for (int c = 3; c >= 1; c--) begin
        if (!mark_in.valid && mark_q[c-1].valid) begin
          err_tag_in = mark_q[c-1];
          err_tag_in.phase = 2'(c);
        end
      end
      if (!mark_in.valid && !mark_q[0].valid && !mark_q[1].valid && !mark_q[2].valid) begin
        err_tag_in = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_q <= '0;
        err_tag_q <= '0;
      end else begin
        mark_q <= {mark_q[1:0], mark_in};
        err_tag_q <= {err_tag_q[TAGS-2:1], err_tag_in};
      end
    end

    assign err_tag = {err_tag_q, err_tag_in};
  end

  cpr_err_tag_t [TAGS-1:0] part_err_tag;

  assign part_err_tag = {err_tag[TAGS-1:1], cpr_err_tag_t'('0)};

  // INPUT REGISTERS
  sym_t [1:0][P-1:0] pol_q;
  logic [PHASE_W-1:0] foe_ph0_q;
  logic [PHASE_W-1:0] foe_dw_q;

  always_ff @(posedge clk_i) begin
    pol_q[0]  <= x_i;
    pol_q[1]  <= y_i;
    foe_ph0_q <= foe_ph0_i;
    foe_dw_q  <= foe_dw_i;
  end

  // POLARIZATIONS
  sym_t [1:0][  P-1:0] pol_out;
  sym_t [1:0][EP4-1:0] pol_err;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    sym_t [P-1:0] pol_mid;
    logic [P-1:0][PHASE_W-1:0] theta;
    logic [P-1:0][PHASE_W-1:0] vv;
    logic [P-1:0][PHASE_W-1:0] phi;
    logic [P-1:0][PHASE_W-1:0] phase;
    trig_split_t [P-1:0] trig;
    logic [P-1:0] middle;
    cpr_tag_t [TAGS-1:0] loop_tag;

    // The DPLL counts its blocks from the latest restart or clear of its own.
    always_comb begin
      for (int s = 0; s < TAGS; s++) begin
        loop_tag[s] = part_tag[s];
        loop_tag[s].first = part_tag[s].first || part_tag[s].clear[pol];
        loop_tag[s].age = part_tag[s].loop_age[pol];
        loop_tag[s].rearm = part_tag[s].pilot_loss[pol];
      end
    end

    // The symbols wait here rather than their angles, because the rotation
    // needs them later anyway.
    svl_pipe #(
        .WIDTH($bits(sym_t) * P),
        .DEPTH(ST_POLAR - ST_IN)
    ) u_mid_pipe (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (pol_q[pol]),
        .q_o   (pol_mid)
    );

    for (genvar lane = 0; lane < P; lane++) begin : g_polar
      logic [CORDIC_ANG_W-1:0] z;
      logic [PHASE_W-1:0] theta_q;
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [SYM_W+1:0] x_unused;
      logic signed [SYM_W+1:0] y_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      svl_cordic #(
          .ITER     (CORDIC_ITER),
          .PER_STAGE(POLAR_PER_STAGE),
          .FOLD_REG (1'b1),
          .IN_W     (SYM_W)
      ) u_polar (
          .clk_i(clk_i),
          .en_i (1'b1),
          .x_i  (pol_mid[lane].re),
          .y_i  (pol_mid[lane].im),
          .z_i  ('0),
          .x_o  (x_unused),
          .y_o  (y_unused),
          .z_o  (z)
      );

      always_ff @(posedge clk_i) begin
        theta_q <= PHASE_W'((z + CORDIC_ANG_W'(8)) >> (CORDIC_ANG_W - PHASE_W));
      end

      assign theta[lane] = theta_q;
    end

    svl_cpr_vv #(
        .P(P)
    ) u_vv (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tag_i   (part_tag),
        .x_i     (pol_q[pol]),
        .theta_i (theta),
        .vv_o    (vv),
        .phi_o   (phi),
        .middle_o(middle)
    );

    svl_cpr_dpll #(
        .P(P)
    ) u_dpll (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tag_i   (loop_tag),
        .phi_i   (phi),
        .vv_i    (vv),
        .middle_i(middle),
        .phase_o (phase),
        .trig_o  (trig),
        .freq_o  (stat_o.freq[pol]),
        .lock_o  (stat_o.lock[pol]),
        .nolock_o(nolock[pol])
    );

    svl_cpr_rotate #(
        .P    (P),
        .EQ_FD(EQ_FD)
    ) u_rotate (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .err_tag_i(part_err_tag),
        .x_mid_i  (pol_mid),
        .foe_ph0_i(foe_ph0_q),
        .foe_dw_i (foe_dw_q),
        .phase_i  (phase),
        .trig_i   (trig),
        .z_o      (pol_out[pol]),
        .err_o    (pol_err[pol])
    );
  end

  // OUTPUTS
  assign x_o = pol_out[0];
  assign y_o = pol_out[1];
  assign side_o = tag[ST_OUT].side;
  assign err_x_o = pol_err[0];
  assign err_y_o = pol_err[1];
  assign err_side_o.valid = err_tag[ST_ERR_OUT].valid;
  assign err_side_o.epoch = err_tag[ST_ERR_OUT].epoch;
  assign err_phase_o = err_tag[ST_ERR_OUT].phase;

  // ASSERTIONS
  `SVL_ASSERT_INIT(a_lanes, P % 4 == 0 && P >= 2 * VV_HALF_MAX)
  `SVL_ASSERT_INIT(a_latency, ST_OUT == LAT_CPR && ST_ERR_OUT == LAT_CPR_ERR)
  // A stream may stop, but it must not resume right after two idles.
  `SVL_ASSERT(a_no_double_idle, side_i.valid ##1 !side_i.valid ##1 !side_i.valid |=> !side_i.valid,
              clk_i, rst_ni)
  // A no-lock request comes with its expired block one stage past the aid.
  `SVL_ASSERT(a_clear_lead, |nolock |-> tag[CLEAR_LEAD].side.valid, clk_i, rst_ni)
  `SVL_ASSERT(a_clear_single, |(clear_wait_q & nolock) == 1'b0, clk_i, rst_ni)
  if (EQ_FD == 0) begin : g_block_asserts
    `SVL_ASSERT(a_error_follows, err_side_o.valid == $past(side_o.valid, LAT_CPR_ERR - LAT_CPR),
                clk_i, rst_ni)
  end else begin : g_mark_asserts
    logic marked_out;
    logic marked_in;
    logic [3:0] marked_past_q;  // marked block on side_o 1 to 4 cycles ago

    assign marked_out = side_o.valid && side_o.mark;
    assign marked_in  = side_i.valid && side_i.mark;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        marked_past_q <= '0;
      end else begin
        marked_past_q <= {marked_past_q[2:0], marked_out};
      end
    end

    `SVL_ASSERT(a_mark_spacing,
                marked_in |-> !$past(marked_in, 1) && !$past(marked_in, 2) && !$past(marked_in, 3),
                clk_i, rst_ni)
    `SVL_ASSERT(a_mark_returns,
                marked_out |=> err_side_o.valid && err_phase_o == 2'd0 ##1
                err_side_o.valid && err_phase_o == 2'd1 ##1
                err_side_o.valid && err_phase_o == 2'd2 ##1
                err_side_o.valid && err_phase_o == 2'd3,
                clk_i, rst_ni)
    `SVL_ASSERT(a_error_has_mark, err_side_o.valid |-> marked_past_q[err_phase_o], clk_i, rst_ni)
  end
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_err_side_known, {err_side_o, err_phase_o}, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_stat_known, stat_o, clk_i, rst_ni)

endmodule
