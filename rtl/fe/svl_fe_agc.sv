// AGC of one polarization: gain, rounding and the block-power loop.
module svl_fe_agc #(
    parameter int P = 32,
    localparam int EP = 2 * P,
    localparam int IN_W = 11,
    localparam int OUT_W = 10,
    localparam int GAIN_W = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              restart_i,
    input  logic                              hold_i,     // drop the update of this cycle
    input  logic                              valid_i,
    input  logic                              en_i,
    input  logic [       3:0]                 shift_i,
    input  logic [      15:0]                 target_i,
    input  logic [    EP-1:0][1:0][ IN_W-1:0] data_i,     // [1] real, [0] imaginary
    output logic [    EP-1:0][1:0][OUT_W-1:0] data_o,
    output logic [GAIN_W-1:0]                 gain_o
);

  `include "svl_assert.svh"

  localparam int GAIN_FRAC = 10;
  localparam logic [GAIN_W-1:0] UNITY = GAIN_W'(1 << GAIN_FRAC);
  localparam int PROD_W = IN_W + GAIN_W + 1;
  localparam int POWER_W = 2 * OUT_W;  // re^2 + im^2 of a saturated sample
  localparam int STAT_N = 1 << $clog2(EP + 1) >> 1;  // largest power of two <= 2P
  localparam int LOG2_STAT = $clog2(STAT_N);
  localparam int SUM_W = POWER_W + LOG2_STAT;
  localparam int ERR_W = POWER_W + 1;
  localparam int STEP_W = ERR_W + 4;  // holds the rounding constant of the largest shift

  typedef struct packed {
    logic        en;
    logic [3:0]  shift;
    logic [15:0] target;
  } tag_t;

  logic        [GAIN_W-1:0]                  gain_q;

  // PRODUCT
  logic signed [PROD_W-1:0]                  gain_eff;
  logic        [    EP-1:0][1:0][PROD_W-1:0] prod_q;
  logic                                      prod_valid_q;
  tag_t                                      prod_tag_q;

  assign gain_eff = PROD_W'(en_i ? gain_q : UNITY);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP; i++) begin
      for (int c = 0; c < 2; c++) begin
        prod_q[i][c] <= PROD_W'($signed(data_i[i][c])) * gain_eff;
      end
    end
  end

  // ROUND AND SATURATE
  localparam logic signed [PROD_W-1:0] OUT_MAX = PROD_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [PROD_W-1:0] OUT_MIN = PROD_W'(-(1 << (OUT_W - 1)));

  logic tag_valid_q;
  tag_t out_tag_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP; i++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [PROD_W-1:0] rounded;
        rounded = ($signed(prod_q[i][c]) + PROD_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC;
        if (rounded > OUT_MAX) data_o[i][c] <= OUT_MAX[OUT_W-1:0];
        else if (rounded < OUT_MIN) data_o[i][c] <= OUT_MIN[OUT_W-1:0];
        else data_o[i][c] <= rounded[OUT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_tag_q   <= '0;
      tag_valid_q  <= 1'b0;
      out_tag_q    <= '0;
    end else begin
      prod_valid_q <= valid_i && !restart_i;
      prod_tag_q   <= '{en: en_i, shift: shift_i, target: target_i};
      tag_valid_q  <= prod_valid_q && !restart_i;
      out_tag_q    <= prod_tag_q;
    end
  end

  // SAMPLE POWER
  logic [STAT_N-1:0][POWER_W-1:0] power_q;
  logic                           power_valid_q;
  tag_t                           power_tag_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < STAT_N; i++) begin
      logic signed [POWER_W:0] re;
      logic signed [POWER_W:0] im;
      re = (POWER_W + 1)'($signed(data_o[i][1]));
      im = (POWER_W + 1)'($signed(data_o[i][0]));
      power_q[i] <= POWER_W'(re * re + im * im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      power_tag_q   <= '0;
    end else begin
      power_valid_q <= tag_valid_q && !restart_i;
      power_tag_q   <= out_tag_q;
    end
  end

  // BLOCK SUM
  logic             sum_valid;
  tag_t             sum_tag;
  logic [SUM_W-1:0] sum;

  svl_sum_tree #(
      .N     (STAT_N),
      .IN_W  (POWER_W),
      .OUT_W (SUM_W),
      .STAGES(3),
      .RADIX (8),
      .SIGNED(1'b0),
      .TAG_W ($bits(tag_t))
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .en_i       (1'b1),
      .valid_i    (power_valid_q),
      .tag_i      (power_tag_q),
      .d_i        (power_q),
      .sum_o      (sum),
      .sum_valid_o(sum_valid),
      .sum_tag_o  (sum_tag)
  );

  // ERROR
  // The rounding constant of the loop step is added here, so that the update
  // stage holds only the shift, one add and the clamp.
  logic signed [STEP_W-1:0] err_q;  // error plus half a step
  logic                     err_valid_q;
  logic                     err_en_q;
  logic        [       4:0] step_shift_q;

  always_ff @(posedge clk_i) begin
    err_q <= STEP_W'(sum_tag.target)
        - STEP_W'(((SUM_W + 1)'(sum) + (SUM_W + 1)'(1 << (LOG2_STAT - 1))) >> LOG2_STAT)
        + (STEP_W'(1) << (5'(sum_tag.shift) + 5'd7));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_en_q    <= 1'b0;
      step_shift_q <= '0;
    end else begin
      err_valid_q <= sum_valid && !restart_i;
      err_en_q    <= sum_tag.en;
      step_shift_q <= 5'(sum_tag.shift) + 5'd8;
    end
  end

  // LOOP UPDATE
  logic signed [STEP_W-1:0] step;
  logic signed [  STEP_W:0] next;

  assign step = err_q >>> step_shift_q;
  assign next = (STEP_W + 1)'(gain_q) + (STEP_W + 1)'(step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= UNITY;
    end else if (restart_i) begin
      gain_q <= UNITY;
    end else if (err_valid_q && !hold_i) begin
      if (!err_en_q) gain_q <= UNITY;
      else if (next < 0) gain_q <= '0;
      else if (next > (STEP_W + 1)'({GAIN_W{1'b1}})) gain_q <= '1;
      else gain_q <= next[GAIN_W-1:0];
    end
  end

  assign gain_o = gain_q;

  `SVL_ASSERT_INIT(a_stat, STAT_N == 64 || STAT_N == 128)
  `SVL_ASSERT_KNOWN(a_gain_known, gain_q, clk_i, rst_ni)
  `SVL_ASSERT(a_clear, restart_i |=> !sum_valid && !err_valid_q, clk_i, rst_ni)

endmodule
