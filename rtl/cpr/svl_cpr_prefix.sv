// Pipelined inclusive prefix sum across lanes, modulo 2**WIDTH.
module svl_cpr_prefix #(
    parameter int N = 32,
    parameter int WIDTH = 16,
    parameter int STAGES = 2
) (
    input  logic                    clk_i,
    input  logic [N-1:0][WIDTH-1:0] value_i,
    output logic [N-1:0][WIDTH-1:0] sum_o
);

  `include "svl_assert.svh"

  localparam int LEVELS = (N > 1) ? $clog2(N) : 1;

  // first level of each stage, levels spread as evenly as the stages allow
  function automatic int stage_start(int stage);
    return (stage * LEVELS) / STAGES;
  endfunction

  logic [STAGES-1:0][N-1:0][WIDTH-1:0] stage_q;

  // KOGGE-STONE LEVELS
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [N-1:0][WIDTH-1:0] level_in;

    if (s == 0) begin : g_first
      assign level_in = value_i;
    end else begin : g_next
      assign level_in = stage_q[s-1];
    end

    always_ff @(posedge clk_i) begin
      logic [N-1:0][WIDTH-1:0] level;
      logic [N-1:0][WIDTH-1:0] next;
      level = level_in;
      for (int lvl = stage_start(s); lvl < stage_start(s + 1); lvl++) begin
        for (int lane = 0; lane < N; lane++) begin
          if (lane >= (1 << lvl)) next[lane] = level[lane] + level[lane-(1<<lvl)];
          else next[lane] = level[lane];
        end
        level = next;
      end
      stage_q[s] <= level;
    end
  end

  assign sum_o = stage_q[STAGES-1];

  `SVL_ASSERT_INIT(a_stages, STAGES >= 1 && STAGES <= LEVELS)

endmodule
