// Interpolator: NCO and 2P cubic Farrow sections per polarization.
module svl_interp
  import svl_pkg::*;
#(
    parameter  int P  = 32,
    localparam int EP = 2 * P
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  smp_t  [        EP-1:0] x_i,
    input  smp_t  [        EP-1:0] y_i,
    input  side_t                  side_i,
    input  logic  [NCO_FRAC_W-1:0] nco_delta_i,
    input  logic                   nco_load_i,
    input  logic  [  NCO_FRAC_W:0] nco_phase_i,
    output smp_t  [        EP-1:0] x_o,
    output smp_t  [        EP-1:0] y_o,
    output logic                   skip_o,
    output side_t                  side_o
);

  `include "svl_assert.svh"

  localparam int T_W = NCO_FRAC_W + 1;  // NCO position, 0 <= T < 2 samples
  localparam int S_W = NCO_FRAC_W + 2;
  localparam int D_W = 17;  // clamped step excess, at most 2^16
  localparam logic [D_W-1:0] D_MAX = D_W'(1) << 16;
  localparam int MU_W = 12;
  localparam int POS_W = 2 + MU_W;  // base offset and mu
  localparam int WIN = EP + 4;
  localparam int FARROW_STAGES = 6;
  localparam int SIDE_DELAY = LAT_INTERP - 2;
  localparam logic [S_W-1:0] ONE = S_W'(1) << NCO_FRAC_W;

  // STEP AND LOAD CONTROLS
  logic [D_W-1:0] delta_q;  // clamped step of the next block
  logic [NCO_FRAC_W-1:0] step_a_q;  // (2P-1)*d
  logic [NCO_FRAC_W-1:0] step_b_q;  // 2P*d
  logic [D_W-1:0] delta_blk_q;
  logic load_q;
  logic [T_W-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q     <= '0;
      step_a_q    <= '0;
      step_b_q    <= '0;
      delta_blk_q <= '0;
      load_q      <= 1'b0;
      phase_q     <= '0;
    end else begin
      delta_q     <= (nco_delta_i > NCO_FRAC_W'(D_MAX)) ? D_MAX : D_W'(nco_delta_i);
      step_a_q    <= NCO_FRAC_W'((EP - 1) * delta_q);
      step_b_q    <= NCO_FRAC_W'(EP * delta_q);
      delta_blk_q <= delta_q;
      load_q      <= nco_load_i;
      phase_q     <= nco_phase_i;
    end
  end

  // INPUT REGISTERS
  smp_t [EP-1:0] x1_q, y1_q, x2_q, y2_q;
  smp_t x_last_q, y_last_q;
  side_t side1_q;

  // An invalid bus enters as zeros, so that unknown data ahead of the first
  // valid block never reach the window of a valid one.
  always_ff @(posedge clk_i) begin
    x1_q     <= side_i.valid ? x_i : '0;
    y1_q     <= side_i.valid ? y_i : '0;
    x2_q     <= x1_q;
    y2_q     <= y1_q;
    x_last_q <= x2_q[EP-1];
    y_last_q <= y2_q[EP-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side1_q <= '0;
    end else begin
      side1_q <= side_i;
    end
  end

  // NCO RECURSION
  // Both candidates are formed in parallel so that the loop is one add, a
  // compare on the top bits and a select.
  logic [T_W-1:0] nco_q;
  logic [S_W-1:0] nco_sum;
  logic [S_W-1:0] nco_plain;
  logic [S_W-1:0] nco_next;
  logic nco_skip;

  assign nco_sum   = S_W'(nco_q) + S_W'(step_a_q);
  assign nco_plain = S_W'(nco_q) + S_W'(step_b_q);
  assign nco_skip  = nco_sum >= ONE;
  assign nco_next  = nco_skip ? nco_sum - ONE : nco_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q <= '0;
    end else if (load_q) begin
      nco_q <= phase_q;
    end else if (side1_q.valid) begin
      nco_q <= T_W'(nco_next);
    end
  end

  // PER-BLOCK POSITION AND STEP
  logic [T_W-1:0] pos0_q;
  logic [EP-1:0][NCO_FRAC_W-1:0] offset_q;  // k*d
  logic skip2_q;
  side_t side2_q;
  logic base_valid_q;

  always_ff @(posedge clk_i) begin
    pos0_q <= nco_q;
    for (int k = 0; k < EP; k++) begin
      offset_q[k] <= NCO_FRAC_W'(k * delta_blk_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side2_q      <= '0;
      skip2_q      <= 1'b0;
      base_valid_q <= 1'b0;
    end else begin
      side2_q      <= side1_q;
      skip2_q      <= side1_q.valid && nco_skip;
      base_valid_q <= side2_q.valid;
    end
  end

  // OUTPUT POSITIONS AND WINDOW
  logic [EP-1:0][1:0] base_q;  // base index minus k
  logic [EP-1:0][MU_W-1:0] mu_q;
  smp_t [WIN-1:0] x_win_q, y_win_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EP; k++) begin
      {base_q[k], mu_q[k]} <= POS_W'((S_W'(pos0_q) + S_W'(offset_q[k])) >> (NCO_FRAC_W - MU_W));
    end
    x_win_q[0] <= x_last_q;
    y_win_q[0] <= y_last_q;
    for (int j = 0; j < EP; j++) begin
      x_win_q[1+j] <= x2_q[j];
      y_win_q[1+j] <= y2_q[j];
    end
    for (int j = 0; j < 3; j++) begin
      x_win_q[EP+1+j] <= x1_q[j];
      y_win_q[EP+1+j] <= y1_q[j];
    end
  end

  // TAP SELECT
  smp_t [EP-1:0][3:0] x_tap_q, y_tap_q;
  logic [EP-1:0][MU_W-1:0] mu_tap_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EP; k++) begin
      int first;
      case (base_q[k])
        2'd0: first = k;
        2'd1: first = k + 1;
        default: first = (k + 2 > EP) ? EP : k + 2;
      endcase
      for (int t = 0; t < 4; t++) begin
        x_tap_q[k][t] <= x_win_q[first+t];
        y_tap_q[k][t] <= y_win_q[first+t];
      end
      mu_tap_q[k] <= mu_q[k];
    end
  end

  // FARROW SECTIONS
  for (genvar k = 0; k < EP; k++) begin : g_out
    svl_farrow #(
        .MU_W(MU_W)
    ) u_xr (
        .clk_i(clk_i),
        .s0_i (x_tap_q[k][0].re),
        .s1_i (x_tap_q[k][1].re),
        .s2_i (x_tap_q[k][2].re),
        .s3_i (x_tap_q[k][3].re),
        .mu_i (mu_tap_q[k]),
        .y_o  (x_o[k].re)
    );

    svl_farrow #(
        .MU_W(MU_W)
    ) u_xi (
        .clk_i(clk_i),
        .s0_i (x_tap_q[k][0].im),
        .s1_i (x_tap_q[k][1].im),
        .s2_i (x_tap_q[k][2].im),
        .s3_i (x_tap_q[k][3].im),
        .mu_i (mu_tap_q[k]),
        .y_o  (x_o[k].im)
    );

    svl_farrow #(
        .MU_W(MU_W)
    ) u_yr (
        .clk_i(clk_i),
        .s0_i (y_tap_q[k][0].re),
        .s1_i (y_tap_q[k][1].re),
        .s2_i (y_tap_q[k][2].re),
        .s3_i (y_tap_q[k][3].re),
        .mu_i (mu_tap_q[k]),
        .y_o  (y_o[k].re)
    );

    svl_farrow #(
        .MU_W(MU_W)
    ) u_yi (
        .clk_i(clk_i),
        .s0_i (y_tap_q[k][0].im),
        .s1_i (y_tap_q[k][1].im),
        .s2_i (y_tap_q[k][2].im),
        .s3_i (y_tap_q[k][3].im),
        .mu_i (mu_tap_q[k]),
        .y_o  (y_o[k].im)
    );
  end

  // SIDEBAND
  svl_pipe #(
      .WIDTH($bits(side_t) + 1),
      .DEPTH(SIDE_DELAY),
      .RESET(1'b1)
  ) u_side (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({side2_q, skip2_q}),
      .q_o   ({side_o, skip_o})
  );

  // ASSERTIONS
  `SVL_ASSERT_INIT(a_budget, SIDE_DELAY + 2 == 3 + FARROW_STAGES + 1)
  `SVL_ASSERT(a_nco_range, !side1_q.valid || nco_next < (S_W'(1) << T_W), clk_i, rst_ni)
  `SVL_ASSERT(a_base_range, !base_valid_q || (base_q[0] != 2'd3 && base_q[EP-1] != 2'd3), clk_i,
              rst_ni)
  `SVL_ASSERT(a_skip_valid, !skip_o || side_o.valid, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT(a_out_known, !side_o.valid || !$isunknown({x_o, y_o}), clk_i, rst_ni)

endmodule
