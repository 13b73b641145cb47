// Output rotation of one polarization and its equalizer error in the equalizer output frame.
module svl_cpr_rotate
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter int P     = 32,
    parameter int EQ_FD = 0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cpr_err_tag_t [   TAGS-1:0]              err_tag_i,  // error lanes of each register
    input  sym_t         [      P-1:0]              x_mid_i,    // register ST_POLAR
    input  logic         [PHASE_W-1:0]              foe_ph0_i,  // register ST_IN
    input  logic         [PHASE_W-1:0]              foe_dw_i,   // register ST_IN
    input  logic         [      P-1:0][PHASE_W-1:0] phase_i,    // register ST_PHASE
    input  trig_split_t  [      P-1:0]              trig_i,     // register ST_PHASE
    output sym_t         [      P-1:0]              z_o,        // register ST_OUT
    output sym_t         [    P/4-1:0]              err_o       // register ST_ERR_OUT
);

  `include "svl_assert.svh"

  localparam int EP4 = P / 4;
  localparam int PROD_W = SYM_W + TRIG_W;
  localparam int POWER_W = 2 * SYM_W + 2;  // CMA modulus difference
  localparam int CMA_W = SYM_W + POWER_W;
  localparam int LEVEL_W = TRIG_W + 11;  // table value times 3 * SYM_ONE
  localparam int ERR_SUM_W = LEVEL_W + 3;
  // The error lanes are formed late, so that only the per-block FOE values
  // and not P/4 lanes of intermediate results wait for the total phase.
  localparam int ST_FOE = ST_OUT - 8;  // FOE angle of the error lanes
  localparam int ST_Y = ST_FOE + 3;  // symbol in the equalizer frame
  localparam int ST_CMA = ST_FOE + 8;
  localparam int SPLIT = 13;  // low bits of the modulus in the first product
  localparam int ST_BETA_TRIG = ST_PHASE + 1;

  typedef struct packed {
    logic signed [PROD_W-1:0] re_cos;
    logic signed [PROD_W-1:0] re_sin;
    logic signed [PROD_W-1:0] im_cos;
    logic signed [PROD_W-1:0] im_sin;
  } prod_t;

  function automatic logic [1:0] err_phase(int stage);
    return err_tag_i[stage].phase;
  endfunction

  // Symbol lane of error lane i. The frequency-domain builds take a quarter of
  // the block per cycle, the others every fourth lane.
  function automatic int lane(int i, logic [1:0] phase);
    return (EQ_FD != 0) ? EP4 * int'(phase) + i : 4 * i + int'(phase);
  endfunction

  // The lane read from the live pipeline. In the frequency-domain builds that
  // is always the first quarter, the others come from the hold registers.
  function automatic int live_lane(int i, logic [1:0] phase);
    return (EQ_FD != 0) ? i : 4 * i + int'(phase);
  endfunction

  // Error lanes of a marked block after its first quarter
  function automatic logic held(int stage);
    return EQ_FD != 0 && err_tag_i[stage].valid && err_tag_i[stage].phase != 2'd0;
  endfunction

  function automatic logic capture(int stage);
    return EQ_FD != 0 && err_tag_i[stage].valid && err_tag_i[stage].phase == 2'd0;
  endfunction

  // SYMBOL ROTATION
  // A negative table value is applied by taking the negated symbol, which is
  // registered beside the symbol itself.
  typedef struct packed {
    logic signed [SYM_W:0] re;
    logic signed [SYM_W:0] im;
  } wide_sym_t;

  sym_t      [P-1:0] x_before;  // register ST_PHASE - 1
  wide_sym_t [P-1:0] x_pos_q;
  wide_sym_t [P-1:0] x_neg_q;
  prod_t     [P-1:0] rot_prod_q;
  sym_t      [P-1:0] x_early;  // register ST_FOE - 1

  svl_pipe #(
      .WIDTH($bits(sym_t) * P),
      .DEPTH(ST_FOE - 1 - ST_POLAR)
  ) u_x_early_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (x_mid_i),
      .q_o   (x_early)
  );

  svl_pipe #(
      .WIDTH($bits(sym_t) * P),
      .DEPTH(ST_PHASE - ST_FOE)
  ) u_x_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (x_early),
      .q_o   (x_before)
  );

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      x_pos_q[k].re <= (SYM_W + 1)'(x_before[k].re);
      x_pos_q[k].im <= (SYM_W + 1)'(x_before[k].im);
      x_neg_q[k].re <= -(SYM_W + 1)'(x_before[k].re);
      x_neg_q[k].im <= -(SYM_W + 1)'(x_before[k].im);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      logic signed [SYM_W:0] re_cos;  // the symbol part that meets the cosine
      logic signed [SYM_W:0] re_sin;
      logic signed [SYM_W:0] im_cos;
      logic signed [SYM_W:0] im_sin;
      re_cos = trig_i[k].cos_neg ? x_neg_q[k].re : x_pos_q[k].re;
      re_sin = trig_i[k].sin_neg ? x_neg_q[k].re : x_pos_q[k].re;
      im_cos = trig_i[k].cos_neg ? x_neg_q[k].im : x_pos_q[k].im;
      im_sin = trig_i[k].sin_neg ? x_neg_q[k].im : x_pos_q[k].im;
      rot_prod_q[k].re_cos <= PROD_W'(re_cos * $signed({1'b0, trig_i[k].cos_mag}));
      rot_prod_q[k].re_sin <= PROD_W'(re_sin * $signed({1'b0, trig_i[k].sin_mag}));
      rot_prod_q[k].im_cos <= PROD_W'(im_cos * $signed({1'b0, trig_i[k].cos_mag}));
      rot_prod_q[k].im_sin <= PROD_W'(im_sin * $signed({1'b0, trig_i[k].sin_mag}));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      z_o[k].re <= SYM_W'(round_sat(
          64'(rot_prod_q[k].re_cos) + 64'(rot_prod_q[k].im_sin), TRIG_SHIFT, SYM_W
      ));
      z_o[k].im <= SYM_W'(round_sat(
          64'(rot_prod_q[k].im_cos) - 64'(rot_prod_q[k].re_sin), TRIG_SHIFT, SYM_W
      ));
    end
  end

  // ERROR LANES AND FOE ANGLE
  logic [PHASE_W-1:0] foe_ph0_late;
  logic [PHASE_W-1:0] foe_dw_late;
  logic [EP4-1:0][PHASE_W-1:0] foe_angle_q;
  sym_t [EP4-1:0] sel_q;

  svl_pipe #(
      .WIDTH(2 * PHASE_W),
      .DEPTH(ST_FOE - 1 - ST_IN)
  ) u_foe_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({foe_ph0_i, foe_dw_i}),
      .q_o   ({foe_ph0_late, foe_dw_late})
  );

  // HOLD REGISTERS
  // The frequency-domain builds keep quarters 1 to 3 of a marked block at the
  // three points where the error lanes read the block: the symbols with their
  // FOE phase, the total phase, and the output symbol for the decision.
  sym_t [EP4-1:0] x_held;  // quarter of the marked block now due
  logic [PHASE_W-1:0] foe_ph0_held;
  logic [PHASE_W-1:0] foe_dw_held;
  logic [EP4-1:0][PHASE_W-1:0] phase_held;
  sym_t [EP4-1:0] z_held;  // quarter 2 or 3

  if (EQ_FD != 0) begin : g_hold
    sym_t [2:0][EP4-1:0] x_hold_q;  // next quarter first
    logic [PHASE_W-1:0] foe_ph0_hold_q;
    logic [PHASE_W-1:0] foe_dw_hold_q;
    logic [2:0][EP4-1:0][PHASE_W-1:0] phase_hold_q;
    sym_t [1:0][EP4-1:0] z_hold_q;

    always_ff @(posedge clk_i) begin
      if (capture(ST_FOE - 1)) begin
        for (int q = 0; q < 3; q++) begin
          x_hold_q[q] <= x_early[(q+1)*EP4+:EP4];
        end
        foe_ph0_hold_q <= foe_ph0_late;
        foe_dw_hold_q  <= foe_dw_late;
      end else if (held(ST_FOE - 1)) begin
        x_hold_q[1:0] <= x_hold_q[2:1];
      end

      if (capture(ST_PHASE)) begin
        for (int q = 0; q < 3; q++) begin
          phase_hold_q[q] <= phase_i[(q+1)*EP4+:EP4];
        end
      end else if (held(ST_PHASE)) begin
        phase_hold_q[1:0] <= phase_hold_q[2:1];
      end

      // The output symbols of the block are in z_o while quarter 1 decides.
      if (held(ST_OUT - 1) && err_phase(ST_OUT - 1) == 2'd1) begin
        z_hold_q[0] <= z_o[2*EP4+:EP4];
        z_hold_q[1] <= z_o[3*EP4+:EP4];
      end else if (held(ST_OUT - 1)) begin
        z_hold_q[0] <= z_hold_q[1];
      end
    end

    assign x_held = x_hold_q[0];
    assign foe_ph0_held = foe_ph0_hold_q;
    assign foe_dw_held = foe_dw_hold_q;
    assign phase_held = phase_hold_q[0];
    assign z_held = z_hold_q[0];
  end else begin : g_no_hold
    assign x_held = '0;
    assign foe_ph0_held = '0;
    assign foe_dw_held = '0;
    assign phase_held = '0;
    assign z_held = '0;
  end

  always_ff @(posedge clk_i) begin
    logic [1:0] phase;
    logic [PHASE_W-1:0] ph0;
    logic [PHASE_W-1:0] dw;
    phase = err_phase(ST_FOE - 1);
    ph0 = held(ST_FOE - 1) ? foe_ph0_held : foe_ph0_late;
    dw = held(ST_FOE - 1) ? foe_dw_held : foe_dw_late;
    for (int i = 0; i < EP4; i++) begin
      foe_angle_q[i] <= ph0 + PHASE_W'(lane(i, phase)) * dw;
      sel_q[i] <= held(ST_FOE - 1) ? x_held[i] : x_early[live_lane(i, phase)];
    end
  end

  // EQUALIZER FRAME
  trig_t [EP4-1:0] foe_trig_q;
  sym_t  [EP4-1:0] sel_trig_q;
  prod_t [EP4-1:0] foe_prod_q;
  sym_t  [EP4-1:0] sel_prod_q;
  sym_t  [EP4-1:0] y_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP4; i++) begin
      foe_trig_q[i] <= trig_lookup(foe_angle_q[i]);
      sel_trig_q[i] <= sel_q[i];
      foe_prod_q[i].re_cos <= PROD_W'(sel_trig_q[i].re * foe_trig_q[i].cos);
      foe_prod_q[i].re_sin <= PROD_W'(sel_trig_q[i].re * foe_trig_q[i].sin);
      foe_prod_q[i].im_cos <= PROD_W'(sel_trig_q[i].im * foe_trig_q[i].cos);
      foe_prod_q[i].im_sin <= PROD_W'(sel_trig_q[i].im * foe_trig_q[i].sin);
      sel_prod_q[i] <= sel_trig_q[i];
      y_q[i].re <= SYM_W'(round_sat(
          64'(foe_prod_q[i].re_cos) - 64'(foe_prod_q[i].im_sin), TRIG_SHIFT, SYM_W
      ));
      y_q[i].im <= SYM_W'(round_sat(
          64'(foe_prod_q[i].im_cos) + 64'(foe_prod_q[i].re_sin), TRIG_SHIFT, SYM_W
      ));
    end
  end

  // MODULUS ERROR
  // CMA and RDE differ only in the squared radius R that |x|^2 is measured
  // against, chosen per block and, for RDE in 16QAM, per symbol ring.
  logic signed [EP4-1:0][POWER_W-1:0] power_re_q;
  logic signed [EP4-1:0][POWER_W-1:0] power_im_q;
  logic signed [EP4-1:0][POWER_W-1:0] power_q;
  logic signed [EP4-1:0][POWER_W-1:0] modulus_q;
  sym_t [EP4-1:0] y_power_q;
  sym_t [EP4-1:0] y_cma_q;
  logic signed [EP4-1:0][CMA_W-1:0] cma_re_q;
  logic signed [EP4-1:0][CMA_W-1:0] cma_im_q;
  sym_t [EP4-1:0] cma_q;

  // y times the modulus as two short products, added in the next cycle
  typedef struct packed {
    logic signed [SYM_W+POWER_W-SPLIT:0] re_high;
    logic signed [SYM_W+SPLIT:0]         re_low;
    logic signed [SYM_W+POWER_W-SPLIT:0] im_high;
    logic signed [SYM_W+SPLIT:0]         im_low;
  } part_t;

  part_t [EP4-1:0] part_q;

  function automatic logic signed [POWER_W-1:0] radius(mod_e modulation, err_mode_e mode,
                                                       logic signed [POWER_W-1:0] power);
    if (modulation != MOD_16QAM) return POWER_W'(CMA_R_QPSK);
    if (mode != ERR_RDE) return POWER_W'(CMA_R_QAM);
    if (power < POWER_W'(RING_LOW)) return POWER_W'(RDE_R_INNER);
    if (power < POWER_W'(RING_HIGH)) return POWER_W'(RDE_R_MIDDLE);
    return POWER_W'(RDE_R_OUTER);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP4; i++) begin
      power_re_q[i] <= POWER_W'(sel_prod_q[i].re * sel_prod_q[i].re);
      power_im_q[i] <= POWER_W'(sel_prod_q[i].im * sel_prod_q[i].im);
      power_q[i] <= power_re_q[i] + power_im_q[i];
      modulus_q[i] <= radius(
          err_tag_i[ST_FOE+4].modulation, err_tag_i[ST_FOE+4].mode, power_q[i]
      ) - power_q[i];
      y_power_q[i] <= y_q[i];
      y_cma_q[i] <= y_power_q[i];
      part_q[i].re_high <= y_cma_q[i].re * ($signed(modulus_q[i]) >>> SPLIT);
      part_q[i].re_low <= y_cma_q[i].re * $signed({1'b0, modulus_q[i][SPLIT-1:0]});
      part_q[i].im_high <= y_cma_q[i].im * ($signed(modulus_q[i]) >>> SPLIT);
      part_q[i].im_low <= y_cma_q[i].im * $signed({1'b0, modulus_q[i][SPLIT-1:0]});
      cma_re_q[i] <= (CMA_W'(part_q[i].re_high) <<< SPLIT) + CMA_W'(part_q[i].re_low);
      cma_im_q[i] <= (CMA_W'(part_q[i].im_high) <<< SPLIT) + CMA_W'(part_q[i].im_low);
      cma_q[i].re <= SYM_W'(round_sat(64'($signed(cma_re_q[i])), CMA_SHIFT, SYM_W));
      cma_q[i].im <= SYM_W'(round_sat(64'($signed(cma_im_q[i])), CMA_SHIFT, SYM_W));
    end
  end

  // BACK-ROTATION ANGLE
  logic [EP4-1:0][PHASE_W-1:0] foe_angle_late;
  trig_t [EP4-1:0] beta_trig_q;

  svl_pipe #(
      .WIDTH(EP4 * PHASE_W),
      .DEPTH(ST_PHASE - ST_FOE)
  ) u_foe_angle_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (foe_angle_q),
      .q_o   (foe_angle_late)
  );

  always_ff @(posedge clk_i) begin
    logic [1:0] phase;
    phase = err_phase(ST_PHASE);
    for (int i = 0; i < EP4; i++) begin
      logic [PHASE_W-1:0] total;
      total = held(ST_PHASE) ? phase_held[i] : phase_i[live_lane(i, phase)];
      // beta plus the table rounding, as the total phase carries it
      beta_trig_q[i] <= trig_table(
          TABLE_INDEX_W'((total + foe_angle_late[i]) >> (PHASE_W - TABLE_INDEX_W))
      );
    end
  end

  // DECISION
  // The slicer reads the rotation sums of the error lanes beside the rounding
  // of z, so the error itself needs one cycle after the output.
  logic [EP4-1:0] neg_re_q;
  logic [EP4-1:0] neg_im_q;
  logic [EP4-1:0] outer_re_q;
  logic [EP4-1:0] outer_im_q;

  always_ff @(posedge clk_i) begin
    logic qam;
    logic [1:0] phase;
    qam   = err_tag_i[ST_OUT-1].modulation == MOD_16QAM;
    phase = err_phase(ST_OUT - 1);
    for (int i = 0; i < EP4; i++) begin
      logic signed [PROD_W+1:0] sum_re;
      logic signed [PROD_W+1:0] sum_im;
      logic signed [PROD_W+1:0] upper;  // z >= 2d
      logic signed [PROD_W+1:0] lower;  // z <= -2d, as z is the floor of the sum
      sym_t z_late;  // a later quarter, decided on its rounded output
      sum_re = (PROD_W + 2)'(rot_prod_q[live_lane(i, phase)].re_cos) + (PROD_W + 2)
          '(rot_prod_q[live_lane(i, phase)].im_sin) + (PROD_W + 2)'(1 << (TRIG_SHIFT - 1));
      sum_im = (PROD_W + 2)'(rot_prod_q[live_lane(i, phase)].im_cos) - (PROD_W + 2)
          '(rot_prod_q[live_lane(i, phase)].re_sin) + (PROD_W + 2)'(1 << (TRIG_SHIFT - 1));
      upper = (PROD_W + 2)'((2 * SYM_QAM_D) << TRIG_SHIFT);
      lower = -(PROD_W + 2)'((2 * SYM_QAM_D - 1) << TRIG_SHIFT);
      z_late = (phase == 2'd1) ? z_o[EP4+i] : z_held[i];
      if (held(ST_OUT - 1)) begin
        neg_re_q[i] <= z_late.re < 0;
        neg_im_q[i] <= z_late.im < 0;
        outer_re_q[i] <= qam && (z_late.re >= SYM_W'(2 * SYM_QAM_D) ||
                                 z_late.re <= -SYM_W'(2 * SYM_QAM_D));
        outer_im_q[i] <= qam && (z_late.im >= SYM_W'(2 * SYM_QAM_D) ||
                                 z_late.im <= -SYM_W'(2 * SYM_QAM_D));
      end else begin
        neg_re_q[i]   <= sum_re < 0;
        neg_im_q[i]   <= sum_im < 0;
        outer_re_q[i] <= qam && (sum_re >= upper || sum_re < lower);
        outer_im_q[i] <= qam && (sum_im >= upper || sum_im < lower);
      end
    end
  end

  // SCALED BACK-ROTATION
  // Cb and Sb times the level A and times 3A, so the error is one sum.
  typedef struct packed {
    logic signed [LEVEL_W-1:0] cos;
    logic signed [LEVEL_W-1:0] sin;
    logic signed [LEVEL_W-1:0] cos3;
    logic signed [LEVEL_W-1:0] sin3;
  } level_t;

  level_t [EP4-1:0] level_q;

  always_ff @(posedge clk_i) begin
    logic qam;
    qam = err_tag_i[ST_OUT-1].modulation == MOD_16QAM;
    for (int i = 0; i < EP4; i++) begin
      if (qam) begin
        level_q[i].cos  <= LEVEL_W'(beta_trig_q[i].cos * DD_LEVEL_QAM);
        level_q[i].sin  <= LEVEL_W'(beta_trig_q[i].sin * DD_LEVEL_QAM);
        level_q[i].cos3 <= LEVEL_W'(beta_trig_q[i].cos * (3 * DD_LEVEL_QAM));
        level_q[i].sin3 <= LEVEL_W'(beta_trig_q[i].sin * (3 * DD_LEVEL_QAM));
      end else begin
        level_q[i].cos  <= LEVEL_W'(beta_trig_q[i].cos * DD_LEVEL_QPSK);
        level_q[i].sin  <= LEVEL_W'(beta_trig_q[i].sin * DD_LEVEL_QPSK);
        level_q[i].cos3 <= LEVEL_W'(beta_trig_q[i].cos * (3 * DD_LEVEL_QPSK));
        level_q[i].sin3 <= LEVEL_W'(beta_trig_q[i].sin * (3 * DD_LEVEL_QPSK));
      end
    end
  end

  // ERROR
  sym_t [EP4-1:0] y_late;
  sym_t [EP4-1:0] cma_late;

  svl_pipe #(
      .WIDTH(EP4 * $bits(sym_t)),
      .DEPTH(ST_OUT - ST_Y)
  ) u_y_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (y_q),
      .q_o   (y_late)
  );

  assign cma_late = cma_q;

  // e = sat12((s.re*A*Cb - s.im*A*Sb + 2^11 - y * 2^12) >> 12), and the same for
  // the imaginary part, which equals the rounded decision point less y.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP4; i++) begin
      logic signed [ERR_SUM_W-1:0] re_cos;  // s.re * A * Cb
      logic signed [ERR_SUM_W-1:0] re_sin;  // s.re * A * Sb
      logic signed [ERR_SUM_W-1:0] im_cos;  // s.im * A * Cb
      logic signed [ERR_SUM_W-1:0] im_sin;  // s.im * A * Sb
      logic signed [ERR_SUM_W-1:0] sum_re;
      logic signed [ERR_SUM_W-1:0] sum_im;
      re_cos = ERR_SUM_W'(outer_re_q[i] ? level_q[i].cos3 : level_q[i].cos);
      re_sin = ERR_SUM_W'(outer_re_q[i] ? level_q[i].sin3 : level_q[i].sin);
      im_cos = ERR_SUM_W'(outer_im_q[i] ? level_q[i].cos3 : level_q[i].cos);
      im_sin = ERR_SUM_W'(outer_im_q[i] ? level_q[i].sin3 : level_q[i].sin);
      if (neg_re_q[i]) begin
        re_cos = -re_cos;
        re_sin = -re_sin;
      end
      if (neg_im_q[i]) begin
        im_cos = -im_cos;
        im_sin = -im_sin;
      end
      sum_re = re_cos - im_sin + ERR_SUM_W'(1 << (TRIG_SHIFT - 1)) -
          (ERR_SUM_W'(y_late[i].re) <<< TRIG_SHIFT);
      sum_im = re_sin + im_cos + ERR_SUM_W'(1 << (TRIG_SHIFT - 1)) -
          (ERR_SUM_W'(y_late[i].im) <<< TRIG_SHIFT);
      unique case (err_tag_i[ST_OUT].mode)
        ERR_CMA, ERR_RDE: err_o[i] <= cma_late[i];
        ERR_DD: begin
          err_o[i].re <= SYM_W'(sat(64'(sum_re >>> TRIG_SHIFT), SYM_W));
          err_o[i].im <= SYM_W'(sat(64'(sum_im >>> TRIG_SHIFT), SYM_W));
        end
        default: err_o[i] <= '0;
      endcase
    end
  end

  `SVL_ASSERT_INIT(
      a_stages,
      ST_BETA_TRIG == ST_OUT - 1 && ST_PHASE + 2 == ST_OUT && ST_CMA == ST_OUT && ST_Y <= ST_OUT && ST_ERR_OUT == ST_OUT + 1)

endmodule
