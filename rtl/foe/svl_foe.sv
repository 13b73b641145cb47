// Frequency offset estimator with feedforward derotation across the P lanes.
module svl_foe
  import svl_pkg::*;
  import svl_foe_pkg::*;
#(
    parameter int P = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    restart_i,
    input  cfg_foe_t                cfg_i,
    input  sym_t      [      P-1:0] x_i,
    input  sym_t      [      P-1:0] y_i,
    input  sym_side_t               side_i,
    output sym_t      [      P-1:0] x_o,
    output sym_t      [      P-1:0] y_o,
    output sym_side_t               side_o,
    output logic      [PHASE_W-1:0] ph0_o,
    output logic      [PHASE_W-1:0] dw_o,
    output stat_foe_t               stat_o
);

  `include "svl_assert.svh"

  localparam int ROT_LAT = 4;
  localparam int OUT_PIPE = LAT_FOE - 1 - ROT_LAT;
  localparam int SIDE_PIPE = LAT_FOE - 1;

  // INPUT STAGE CONFIGURATION
  logic               primed_q;
  logic               epoch_q;
  logic               en_q;
  logic [PHASE_W-1:0] manual_q;
  logic               load_cfg;
  logic               en_now;
  logic [PHASE_W-1:0] manual_now;

  assign load_cfg = side_i.valid && (!primed_q || side_i.epoch != epoch_q);
  assign en_now = load_cfg ? cfg_i.en : en_q;
  assign manual_now = load_cfg ? cfg_i.dw_manual : manual_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
      epoch_q  <= 1'b0;
      en_q     <= 1'b0;
      manual_q <= '0;
    end else if (load_cfg) begin
      primed_q <= 1'b1;
      epoch_q  <= side_i.epoch;
      en_q     <= cfg_i.en;
      manual_q <= cfg_i.dw_manual;
    end
  end

  // BLOCK PHASE
  // The block in the restart cycle already starts from zero phase and zero estimate.
  logic [PHASE_W-1:0] dw_est;
  logic               restart1_q;
  logic               est_en_q;
  logic [        3:0] est_win_q;
  logic [        3:0] est_avg_q;
  logic [PHASE_W-1:0] dw_hold_q;
  logic [PHASE_W-1:0] dw_use;
  logic [PHASE_W-1:0] ph0_q;
  logic [PHASE_W-1:0] ph0_now;
  logic [PHASE_W-1:0] dw_now;
  logic [PHASE_W-1:0] dw_stat_q;

  assign ph0_now = restart_i ? '0 : ph0_q;
  assign dw_now  = !en_now ? manual_now : dw_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ph0_q     <= '0;
      dw_stat_q <= '0;
    end else if (side_i.valid) begin
      ph0_q     <= ph0_now + PHASE_W'(P * dw_now);
      dw_stat_q <= dw_now;
    end else begin
      ph0_q <= ph0_now;
    end
  end

  // INPUT REGISTER
  sym_t      [      P-1:0] x1_q;
  sym_t      [      P-1:0] y1_q;
  sym_side_t               side1_q;
  logic      [PHASE_W-1:0] ph01_q;
  logic      [PHASE_W-1:0] dw1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side1_q <= '{valid: 1'b0, epoch: 1'b0, mode: ERR_NONE, usable: 1'b0, mark: 1'b0};
    end else begin
      side1_q <= side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    x1_q   <= x_i;
    y1_q   <= y_i;
    ph01_q <= ph0_now;
    dw1_q  <= dw_now;
  end

  // The estimator reads the input block from copies of its own, one for the
  // current symbol and one for the previous, so no register drives both its
  // differential products and the derotation.
  (* keep *)sym_t [P-1:0] est_x_q;
  (* keep *)sym_t [P-1:0] est_y_q;
  (* keep *)sym_t [P-1:0] est_x_prev_q;
  (* keep *)sym_t [P-1:0] est_y_prev_q;

  always_ff @(posedge clk_i) begin
    est_x_q      <= x_i;
    est_y_q      <= y_i;
    est_x_prev_q <= x_i;
    est_y_prev_q <= y_i;
  end

  // ESTIMATOR INPUT
  // The estimator works on the registered block, a cycle behind the port. Its
  // output is taken as it was when the previous valid block entered it, so a
  // block always sees the estimate of exactly one block more latency whatever
  // the idle pattern. The delayed restart masks the stale output meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart1_q <= 1'b0;
      est_en_q   <= 1'b0;
      est_win_q  <= '0;
      est_avg_q  <= '0;
      dw_hold_q  <= '0;
    end else begin
      restart1_q <= restart_i;
      est_en_q   <= cfg_i.en;
      est_win_q  <= cfg_i.win_log2;
      est_avg_q  <= cfg_i.avg_shift;
      if (restart_i || restart1_q) dw_hold_q <= '0;
      else if (side1_q.valid) dw_hold_q <= dw_est;
    end
  end

  assign dw_use = (restart_i || restart1_q) ? '0 : side1_q.valid ? dw_est : dw_hold_q;

  svl_foe_est #(
      .P(P)
  ) u_est (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart1_q),
      .en_i       (est_en_q),
      .win_log2_i (est_win_q),
      .avg_shift_i(est_avg_q),
      .x_i        (est_x_q),
      .y_i        (est_y_q),
      .x_prev_i   (est_x_prev_q),
      .y_prev_i   (est_y_prev_q),
      .valid_i    (side1_q.valid),
      .epoch_i    (side1_q.epoch),
      .usable_i   (side1_q.usable),
      .dw_o       (dw_est)
  );

  // DEROTATION
  sym_t [P-1:0] rot_x;
  sym_t [P-1:0] rot_y;

  svl_foe_rot #(
      .P(P)
  ) u_rot (
      .clk_i(clk_i),
      .x_i  (x1_q),
      .y_i  (y1_q),
      .ph0_i(ph01_q),
      .dw_i (dw1_q),
      .x_o  (rot_x),
      .y_o  (rot_y)
  );

  svl_pipe #(
      .WIDTH(2 * P * $bits(sym_t)),
      .DEPTH(OUT_PIPE)
  ) u_out_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({rot_y, rot_x}),
      .q_o   ({y_o, x_o})
  );

  svl_pipe #(
      .WIDTH(2 * PHASE_W),
      .DEPTH(SIDE_PIPE)
  ) u_phase_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({ph01_q, dw1_q}),
      .q_o   ({ph0_o, dw_o})
  );

  svl_pipe #(
      .WIDTH($bits(sym_side_t)),
      .DEPTH(SIDE_PIPE),
      .RESET(1'b1)
  ) u_side_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (side1_q),
      .q_o   (side_o)
  );

  assign stat_o = '{dw: dw_stat_q};

  `SVL_ASSERT_INIT(a_pipe_fits, OUT_PIPE >= 0)
  `SVL_ASSERT_KNOWN(a_side_known, side_o.valid, clk_i, rst_ni)
  `SVL_ASSERT(a_phase_known, !side_o.valid || !$isunknown({ph0_o, dw_o}), clk_i, rst_ni)

endmodule
