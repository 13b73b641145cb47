// Pipelined adder tree that reduces its inputs by RADIX in every register stage.
module svl_sum_tree #(
    parameter int N = 8,
    parameter int IN_W = 16,
    parameter int OUT_W = 20,
    parameter int STAGES = 2,
    parameter int RADIX = 4,  // inputs per adder, 4 or 8
    parameter bit SIGNED = 1'b1,
    parameter int TAG_W = 1,
    localparam int GROUP = RADIX ** STAGES,
    localparam int OUT_N = (N + GROUP - 1) / GROUP
) (
    input  logic                        clk_i,
    input  logic                        rst_ni = 1'b1,
    input  logic                        clear_i = 1'b0,  // drops every valid in flight
    input  logic                        en_i,            // all stages shift together
    input  logic                        valid_i = 1'b0,
    input  logic [TAG_W-1:0]            tag_i = '0,
    input  logic [    N-1:0][ IN_W-1:0] d_i,
    output logic [OUT_N-1:0][OUT_W-1:0] sum_o,
    output logic                        sum_valid_o,
    output logic [TAG_W-1:0]            sum_tag_o
);

  `include "svl_assert.svh"

  localparam int M = GROUP * OUT_N;

  logic [M-1:0][OUT_W-1:0] padded;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      padded[i] = SIGNED ? OUT_W'($signed(d_i[i])) : OUT_W'(d_i[i]);
    end
    for (int i = N; i < M; i++) begin
      padded[i] = '0;
    end
  end

  // ADDERS
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int COUNT = M / (RADIX ** (s + 1));
    logic [RADIX*COUNT-1:0][OUT_W-1:0] in;
    logic [      COUNT-1:0][OUT_W-1:0] sum_q;

    if (s == 0) begin : g_first
      assign in = padded;
    end else begin : g_next
      assign in = g_stage[s-1].sum_q;
    end

    // Inputs that are padding zeros fall away in synthesis.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int k = 0; k < COUNT; k++) begin
          if (RADIX == 4) begin
            sum_q[k] <= (in[4*k] + in[4*k+1]) + (in[4*k+2] + in[4*k+3]);
          end else begin
            sum_q[k] <= ((in[8*k] + in[8*k+1]) + (in[8*k+2] + in[8*k+3]))
                + ((in[8*k+4] + in[8*k+5]) + (in[8*k+6] + in[8*k+7]));
          end
        end
      end
    end
  end

  assign sum_o = g_stage[STAGES-1].sum_q;

  // VALID AND TAG
  // A tree whose sum needs no valid leaves these ports open, and synthesis
  // removes the pipeline.
  logic [STAGES-1:0]            valid_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      if (clear_i) begin
        valid_q <= '0;
      end else if (en_i) begin
        valid_q <= STAGES'({valid_q, valid_i});
      end
      if (en_i) begin
        tag_q[0] <= tag_i;
        for (int s = 1; s < STAGES; s++) begin
          tag_q[s] <= tag_q[s-1];
        end
      end
    end
  end

  assign sum_valid_o = valid_q[STAGES-1];
  assign sum_tag_o   = tag_q[STAGES-1];

  // ASSERTIONS
  `SVL_ASSERT_INIT(a_widths, OUT_W >= IN_W && STAGES >= 1 && TAG_W >= 1)
  `SVL_ASSERT_INIT(a_radix, RADIX == 4 || RADIX == 8)
  `SVL_ASSERT(a_clear, clear_i |=> !sum_valid_o, clk_i, rst_ni)

endmodule
