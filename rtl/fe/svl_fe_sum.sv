// Three-stage pipelined sum of one block statistic, with a tag and valid.
module svl_fe_sum #(
    parameter  int COUNT  = 64,
    parameter  int IN_W   = 11,
    parameter  bit SIGNED = 1'b1,
    parameter  int TAG_W  = 1,
    localparam int OUT_W  = IN_W + $clog2(COUNT)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,  // drop every sum in flight
    input  logic                       valid_i,
    input  logic [TAG_W-1:0]           tag_i,
    input  logic [COUNT-1:0][IN_W-1:0] data_i,
    output logic                       valid_o,
    output logic [TAG_W-1:0]           tag_o,
    output logic [OUT_W-1:0]           sum_o
);

  `include "svl_assert.svh"

  localparam int GROUP = 8;
  localparam int FIRST = COUNT / GROUP;
  localparam int SECOND = (FIRST + GROUP - 1) / GROUP;
  localparam int FIRST_W = IN_W + $clog2(GROUP);
  localparam int SECOND_W = FIRST_W + $clog2(GROUP);

  // VALID AND TAG
  logic [2:0]            valid_q;
  logic [2:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= clear_i ? 3'b000 : {valid_q[1:0], valid_i};
      tag_q   <= {tag_q[1:0], tag_i};
    end
  end

  // GROUPS OF EIGHT
  logic [FIRST-1:0][FIRST_W-1:0] first_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < FIRST; g++) begin
      logic [OUT_W-1:0] acc;
      acc = '0;
      for (int i = 0; i < GROUP; i++) begin
        acc += SIGNED ? OUT_W'($signed(data_i[g*GROUP+i])) : OUT_W'(data_i[g*GROUP+i]);
      end
      first_q[g] <= acc[FIRST_W-1:0];
    end
  end

  // GROUPS OF SIXTY-FOUR
  logic [SECOND-1:0][SECOND_W-1:0] second_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < SECOND; g++) begin
      logic [OUT_W-1:0] acc;
      acc = '0;
      for (int i = g * GROUP; i < FIRST && i < (g + 1) * GROUP; i++) begin
        acc += SIGNED ? OUT_W'($signed(first_q[i])) : OUT_W'(first_q[i]);
      end
      second_q[g] <= acc[SECOND_W-1:0];
    end
  end

  // TOTAL
  always_ff @(posedge clk_i) begin
    logic [OUT_W-1:0] acc;
    acc = '0;
    for (int g = 0; g < SECOND; g++) begin
      acc += SIGNED ? OUT_W'($signed(second_q[g])) : OUT_W'(second_q[g]);
    end
    sum_o <= acc;
  end

  assign valid_o = valid_q[2];
  assign tag_o   = tag_q[2];

  `SVL_ASSERT_INIT(a_count, COUNT % GROUP == 0 && SECOND <= GROUP)
  `SVL_ASSERT(a_clear, clear_i |=> !valid_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)

endmodule
