// Miter of svl_fe_dc against a mutated copy of it, from reset.
module svl_fe_dc_miter #(
    parameter  int P     = 32,
    localparam int EP    = 2 * P,
    localparam int IN_W  = 10,
    localparam int OUT_W = 11
) (
    input logic                    held_i,     // tied off by the task
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    restart_i,
    input logic                    hold_i,
    input logic                    valid_i,
    input logic                    en_i,
    input logic [   3:0]           shift_i,
    input logic [EP-1:0][IN_W-1:0] data_i
);

  logic [EP-1:0][OUT_W-1:0] gold_data, mutant_data;

  svl_fe_dc #(
      .P(P)
  ) u_gold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_i),
      .hold_i   (hold_i),
      .valid_i  (valid_i),
      .en_i     (en_i),
      .shift_i  (shift_i),
      .data_i   (data_i),
      .data_o   (gold_data)
  );

  svl_fe_dc_mutant #(
      .P(P)
  ) u_mutant (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_i),
      .hold_i   (hold_i),
      .valid_i  (valid_i),
      .en_i     (en_i),
      .shift_i  (shift_i),
      .data_i   (data_i),
      .data_o   (mutant_data)
  );

  // START
  // Both copies start in reset, and a register without a reset powers up
  // with the same value in both, because the mutation does not touch it.
  // With held_i low (run task) the reset is then released for good, and with
  // held_i high (reset task) it stays asserted. A cycle in reset shows every
  // reset register at its reset value, so a trace that mixes the two only
  // passes through states that one of the tasks checks. A constant reset
  // within each task keeps the induction fast.
  logic first;

  svl_initstate u_initstate (.init_o(first));

  always_comb begin
    if (held_i) begin
      assume (!rst_ni);
    end else begin
      assume (first != rst_ni);
    end
  end

  // OUTPUTS
  always_comb begin
    assert (gold_data == mutant_data);
  end

  // REGISTERS
  // Every register but the step tag and the tree behind it is equal in both
  // copies. The tag differs only while no block stands beside it, and a tree
  // stage holds the same sum and tag wherever its block is valid.
  `include "correspondence.svh"

  always_comb begin
    assert (!u_gold.stat_valid_q || u_gold.tag_q == u_mutant.tag_q);
    for (int s = 0; s < 3; s++) begin
      assert (!u_gold.u_sum.valid_q[s] || u_gold.u_sum.tag_q[s] == u_mutant.u_sum.tag_q[s]);
    end
    assert (!u_gold.u_sum.valid_q[0]
        || u_gold.u_sum.g_stage[0].sum_q == u_mutant.u_sum.g_stage[0].sum_q);
    assert (!u_gold.u_sum.valid_q[1]
        || u_gold.u_sum.g_stage[1].sum_q == u_mutant.u_sum.g_stage[1].sum_q);
    assert (!u_gold.u_sum.valid_q[2]
        || u_gold.u_sum.g_stage[2].sum_q == u_mutant.u_sum.g_stage[2].sum_q);
  end

endmodule
