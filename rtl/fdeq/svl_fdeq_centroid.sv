// Energy-weighted tap moments of the X-output and Y-output filters, one filter per step.
module svl_fdeq_centroid
  import svl_pkg::*;
  import svl_eq_pkg::*;
  import svl_fdeq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          restart_i,
    input  logic                          step_i,
    input  logic                          read_i,
    input  logic        [FD_FILTER_W-1:0] read_filter_i,
    input  fd_filter_t                    read_taps_i,
    input  logic                          flip_i,
    input  logic                          joint_i,           // phase of the new set
    output logic signed [           15:0] centroid_o,
    output logic signed [           15:0] centroid_y_o,
    output logic                          centroid_valid_o,
    output logic                          centroid_joint_o
);

  `include "svl_assert.svh"

  localparam int HALF = FD_CENTRE;
  localparam int SQ_W = 2 * TAP_W;
  localparam int E_W = TAP_W;  // (re^2 + im^2) >> 16 is at most 32768
  localparam int D_W = E_W + 1;
  localparam int W_W = D_W + $clog2(HALF) + 1;
  localparam int MOMENT_W = 26;
  localparam int TOTAL_W = MOMENT_W + 1;
  localparam int TREE_STAGES = 3;

  // CONTROL
  logic [            3:0]                  valid_q;  // taps, squares, energies, differences
  logic [            3:0][FD_FILTER_W-1:0] filter_q;
  logic                                    weight_valid_q;
  logic [FD_FILTER_W-1:0]                  weight_filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      filter_q        <= '0;
      weight_valid_q  <= 1'b0;
      weight_filter_q <= '0;
    end else if (restart_i) begin
      valid_q        <= '0;
      weight_valid_q <= 1'b0;
    end else if (step_i) begin
      valid_q         <= {valid_q[2:0], read_i};
      filter_q        <= {filter_q[2:0], read_filter_i};
      weight_valid_q  <= valid_q[3];
      weight_filter_q <= filter_q[3];
    end
  end

  // TAP ENERGIES
  function automatic logic [SQ_W-1:0] square(logic signed [TAP_W-1:0] value);
    logic [TAP_W-1:0] size;
    size = value[TAP_W-1] ? TAP_W'(-value) : TAP_W'(value);
    return SQ_W'(size) * SQ_W'(size);
  endfunction

  // The read taps are registered before the squares, because they come through the
  // filter select of the engine's transform input.
  fd_filter_t                          taps_q;
  logic        [FD_TAPS-1:0][SQ_W-1:0] sq_re_q;
  logic        [FD_TAPS-1:0][SQ_W-1:0] sq_im_q;
  logic        [FD_TAPS-1:0][ E_W-1:0] energy_q;
  logic signed [    D_W-1:0]           diff_q   [1:HALF];  // unpacked to keep each element signed

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      taps_q <= read_taps_i;
      for (int k = 0; k < FD_TAPS; k++) begin
        sq_re_q[k]  <= square(taps_q[k].re);
        sq_im_q[k]  <= square(taps_q[k].im);
        energy_q[k] <= E_W'(((SQ_W + 1)'(sq_re_q[k]) + (SQ_W + 1)'(sq_im_q[k])) >> 16);
      end
      for (int i = 1; i <= HALF; i++) begin
        diff_q[i] <= $signed(D_W'(energy_q[HALF+i])) - $signed(D_W'(energy_q[HALF-i]));
      end
    end
  end

  // WEIGHTS AND SUM
  logic [       HALF-1:0][W_W-1:0] weighted_q;
  logic [   MOMENT_W-1:0]          moment;
  logic                            moment_valid;
  logic [FD_FILTER_W-1:0]          moment_filter;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      for (int i = 1; i <= HALF; i++) begin
        weighted_q[i-1] <= W_W'(diff_q[i]) * W_W'(i);
      end
    end
  end

  svl_sum_tree #(
      .N     (HALF),
      .IN_W  (W_W),
      .OUT_W (MOMENT_W),
      .STAGES(TREE_STAGES),
      .TAG_W (FD_FILTER_W)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .en_i       (step_i),
      .valid_i    (weight_valid_q),
      .tag_i      (weight_filter_q),
      .d_i        (weighted_q),
      .sum_o      (moment),
      .sum_valid_o(moment_valid),
      .sum_tag_o  (moment_filter)
  );

  // PAIRS OF FILTERS
  logic signed [TOTAL_W-1:0] total_x_q;
  logic signed [TOTAL_W-1:0] total_y_q;
  logic signed [TOTAL_W-1:0] moment_wide;

  assign moment_wide = TOTAL_W'($signed(moment));

  always_ff @(posedge clk_i) begin
    if (step_i && moment_valid) begin
      unique case (moment_filter)
        FD_FILTER_W'(F_XX): total_x_q <= moment_wide;
        FD_FILTER_W'(F_XY): total_x_q <= total_x_q + moment_wide;
        FD_FILTER_W'(F_YX): total_y_q <= moment_wide;
        default: total_y_q <= total_y_q + moment_wide;
      endcase
    end
  end

  function automatic logic signed [15:0] sat16(logic signed [TOTAL_W-1:0] value);
    if (value > TOTAL_W'(32767)) return 16'sd32767;
    if (value < -TOTAL_W'(32768)) return -16'sd32768;
    return value[15:0];
  endfunction

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centroid_o       <= '0;
      centroid_y_o     <= '0;
      centroid_valid_o <= 1'b0;
      centroid_joint_o <= 1'b0;
    end else if (restart_i) begin
      centroid_o       <= '0;
      centroid_y_o     <= '0;
      centroid_valid_o <= 1'b0;
      centroid_joint_o <= 1'b0;
    end else begin
      centroid_valid_o <= flip_i;
      if (flip_i) begin
        centroid_o       <= sat16(total_x_q);
        centroid_y_o     <= sat16(total_y_q);
        centroid_joint_o <= joint_i;
      end
    end
  end

  `SVL_ASSERT_INIT(a_half, FD_TAPS == 2 * HALF + 1)
  `SVL_ASSERT(a_flip_after_sums, !(flip_i && (|valid_q || weight_valid_q || moment_valid)), clk_i,
              rst_ni)

endmodule
