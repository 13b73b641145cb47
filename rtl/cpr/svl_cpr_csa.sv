// Carry-save reduction of unsigned operands to a sum and a carry word.
module svl_cpr_csa #(
    parameter int N = 8,
    parameter int W = 16  // wide enough for the total, so no carry is lost
) (
    input  logic [N-1:0][W-1:0] operand_i,
    output logic [W-1:0]        sum_o,
    output logic [W-1:0]        carry_o
);

  `include "svl_assert.svh"

  // Every full group of three becomes two words, and the rest pass on.
  function automatic int count_at(int level);
    int n;
    n = N;
    for (int i = 0; i < level; i++) n = n - n / 3;
    return n;
  endfunction

  function automatic int level_count();
    int n;
    int levels;
    n = N;
    levels = 0;
    while (n > 2) begin
      n = n - n / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = level_count();

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int COUNT = count_at(l);
    logic [COUNT-1:0][W-1:0] word;

    if (l == 0) begin : g_in
      assign word = operand_i;
    end else begin : g_reduce
      localparam int PREV = count_at(l - 1);
      localparam int GROUPS = PREV / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] c;
        assign a = g_level[l-1].word[3*g];
        assign b = g_level[l-1].word[3*g+1];
        assign c = g_level[l-1].word[3*g+2];
        assign word[2*g] = a ^ b ^ c;
        assign word[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < PREV - 3 * GROUPS; r++) begin : g_pass
        assign word[2*GROUPS+r] = g_level[l-1].word[3*GROUPS+r];
      end
    end
  end

  assign sum_o = g_level[LEVELS].word[0];

  if (count_at(LEVELS) > 1) begin : g_two
    assign carry_o = g_level[LEVELS].word[1];
  end else begin : g_one
    assign carry_o = '0;
  end

  `SVL_ASSERT_INIT(a_operands, N >= 1 && W >= 1)

endmodule
