// Pipelined signed adder tree with a register after every second level.
module svl_timing_sum #(
    parameter  int N      = 64,
    parameter  int IN_W   = 16,
    localparam int LEVELS = (N > 1) ? $clog2(N) : 1,
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                              clk_i,
    input  logic signed [    N-1:0][IN_W-1:0] d_i,
    output logic signed [OUT_W-1:0]           sum_o
);

  `include "svl_assert.svh"

  localparam int WIDTH = 1 << LEVELS;

  // LEVEL ARRAYS
  logic signed [LEVELS:0][WIDTH-1:0][OUT_W-1:0] level;

  for (genvar i = 0; i < WIDTH; i++) begin : g_leaf
    if (i < N) begin : g_used
      assign level[0][i] = OUT_W'($signed(d_i[i]));
    end else begin : g_pad
      assign level[0][i] = '0;
    end
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int COUNT = WIDTH >> (l + 1);
    logic signed [COUNT-1:0][OUT_W-1:0] add;

    for (genvar i = 0; i < COUNT; i++) begin : g_add
      assign add[i] = level[l][2*i] + level[l][2*i+1];
    end

    // Unused upper entries of a level stay zero.
    if (l % 2 == 1 || l == LEVELS - 1) begin : g_reg
      logic signed [COUNT-1:0][OUT_W-1:0] add_q;
      always_ff @(posedge clk_i) begin
        add_q <= add;
      end
      for (genvar i = 0; i < WIDTH; i++) begin : g_out
        if (i < COUNT) begin : g_live
          assign level[l+1][i] = add_q[i];
        end else begin : g_zero
          assign level[l+1][i] = '0;
        end
      end
    end else begin : g_comb
      for (genvar i = 0; i < WIDTH; i++) begin : g_out
        if (i < COUNT) begin : g_live
          assign level[l+1][i] = add[i];
        end else begin : g_zero
          assign level[l+1][i] = '0;
        end
      end
    end
  end

  assign sum_o = level[LEVELS][0];

  `SVL_ASSERT_INIT(a_size, N >= 2)

endmodule
