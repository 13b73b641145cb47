// DC removal of one ADC lane by a leaky block-mean loop.
module svl_fe_dc #(
    parameter int P = 32,
    localparam int EP = 2 * P,
    localparam int IN_W = 10,  // two fraction bits
    localparam int OUT_W = 11
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     restart_i,
    input  logic                     hold_i,     // drop the update of this cycle
    input  logic                     valid_i,
    input  logic                     en_i,
    input  logic [   3:0]            shift_i,
    input  logic [EP-1:0][ IN_W-1:0] data_i,
    output logic [EP-1:0][OUT_W-1:0] data_o
);

  `include "svl_assert.svh"

  localparam int DC_W = 16;  // 8 fraction bits
  localparam int DC_FRAC = 8;
  localparam int STAT_N = 1 << $clog2(EP + 1) >> 1;  // largest power of two <= 2P
  localparam int LOG2_STAT = $clog2(STAT_N);
  localparam int SUM_W = OUT_W + LOG2_STAT;
  localparam int TAG_W = 6;  // enable and the step shift
  localparam int NEXT_W = ((DC_W > SUM_W + 1) ? DC_W : SUM_W + 1) + 1;

  logic signed [   DC_W-1:0] dc_q;

  // SUBTRACT
  logic signed [  OUT_W-1:0] offset;
  logic                      stat_valid_q;
  logic        [  TAG_W-1:0] tag_q;

  logic        [     DC_W:0] dc_rounding;
  logic        [  OUT_W-1:0] dc_rounded;
  logic        [DC_FRAC-3:0] unused_fraction;

  assign dc_rounding = (DC_W + 1)'(dc_q) + (DC_W + 1)'(1 << (DC_FRAC - 3));
  assign {dc_rounded, unused_fraction} = dc_rounding;
  assign offset = en_i ? dc_rounded : '0;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EP; i++) begin
      data_o[i] <= OUT_W'($signed(data_i[i])) - offset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
      tag_q        <= '0;
    end else begin
      stat_valid_q <= valid_i && !restart_i;
      tag_q        <= {en_i, 5'(shift_i) + 5'(LOG2_STAT - 6)};
    end
  end

  // BLOCK SUM
  logic                      sum_valid;
  logic [TAG_W-1:0]          sum_tag;

  // The rounding constant of the loop step rides in the tree as one more input,
  // so that the update stage holds only the shift, one add and the clamp.
  logic [ STAT_N:0][SUM_W:0] tree_in;
  logic [  SUM_W:0]          sum_rounded;

  always_comb begin
    for (int i = 0; i < STAT_N; i++) begin
      tree_in[i] = (SUM_W + 1)'($signed(data_o[i]));
    end
    tree_in[STAT_N] = (tag_q[4:0] == '0) ? '0 : (SUM_W + 1)'(1) << (tag_q[4:0] - 1'b1);
  end

  svl_sum_tree #(
      .N     (STAT_N + 1),
      .IN_W  (SUM_W + 1),
      .OUT_W (SUM_W + 1),
      .STAGES(3),
      .RADIX (8),
      .TAG_W (TAG_W)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .en_i       (1'b1),
      .valid_i    (stat_valid_q),
      .tag_i      (tag_q),
      .d_i        (tree_in),
      .sum_o      (sum_rounded),
      .sum_valid_o(sum_valid),
      .sum_tag_o  (sum_tag)
  );

  // LOOP UPDATE
  logic                     sum_en;
  logic signed [   SUM_W:0] step;
  logic signed [NEXT_W-1:0] next;

  assign sum_en = sum_tag[TAG_W-1];
  assign step   = $signed(sum_rounded) >>> sum_tag[4:0];
  assign next   = NEXT_W'(dc_q) + NEXT_W'(step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (restart_i) begin
      dc_q <= '0;
    end else if (sum_valid && !hold_i) begin
      if (!sum_en) dc_q <= '0;
      else if (next > NEXT_W'((1 << (DC_W - 1)) - 1)) dc_q <= DC_W'((1 << (DC_W - 1)) - 1);
      else if (next < -NEXT_W'(1 << (DC_W - 1))) dc_q <= DC_W'(-(1 << (DC_W - 1)));
      else dc_q <= DC_W'(next);
    end
  end

  `SVL_ASSERT_INIT(a_stat, STAT_N == 64 || STAT_N == 128)
  `SVL_ASSERT_KNOWN(a_dc_known, dc_q, clk_i, rst_ni)
  `SVL_ASSERT(a_clear, restart_i |=> !sum_valid, clk_i, rst_ni)

endmodule
