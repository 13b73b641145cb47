// Miter of svl_pilot against a mutated copy of it, from reset.
module svl_pilot_miter
  import svl_pkg::*;
#(
    parameter int P = 4
) (
    input logic               held_i,     // tied off by the task
    input logic               clk_i,
    input logic               rst_ni,
    input logic               restart_i,
    input cfg_pilot_t         cfg_i,
    input sym_t       [P-1:0] x_i,
    input sym_t       [P-1:0] y_i,
    input sym_side_t          side_i
);

  sym_t [P-1:0] gold_x, mutant_x;
  sym_t [P-1:0] gold_y, mutant_y;
  logic [P-1:0] gold_flag_x, mutant_flag_x;
  logic [P-1:0] gold_flag_y, mutant_flag_y;
  logic [1:0] gold_lock, mutant_lock;
  side_t gold_side, mutant_side;
  stat_pilot_t gold_stat, mutant_stat;

  svl_pilot #(
      .P(P)
  ) u_gold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_i),
      .cfg_i    (cfg_i),
      .x_i      (x_i),
      .y_i      (y_i),
      .side_i   (side_i),
      .x_o      (gold_x),
      .y_o      (gold_y),
      .flag_x_o (gold_flag_x),
      .flag_y_o (gold_flag_y),
      .lock_o   (gold_lock),
      .side_o   (gold_side),
      .stat_o   (gold_stat)
  );

  svl_pilot_mutant #(
      .P(P)
  ) u_mutant (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_i),
      .cfg_i    (cfg_i),
      .x_i      (x_i),
      .y_i      (y_i),
      .side_i   (side_i),
      .x_o      (mutant_x),
      .y_o      (mutant_y),
      .flag_x_o (mutant_flag_x),
      .flag_y_o (mutant_flag_y),
      .lock_o   (mutant_lock),
      .side_o   (mutant_side),
      .stat_o   (mutant_stat)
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
    assert (gold_x == mutant_x);
    assert (gold_y == mutant_y);
    assert (gold_flag_x == mutant_flag_x);
    assert (gold_flag_y == mutant_flag_y);
    assert (gold_lock == mutant_lock);
    assert (gold_side == mutant_side);
    assert (gold_stat == mutant_stat);
  end

  // REGISTERS
  // Every register but the error limit and its stages is equal in both
  // copies. The working limit differs only until the first load, and a stage
  // differs only beside an invalid block.
  `include "correspondence.svh"

  always_comb begin
    assert (!u_gold.loaded_q || u_gold.err_limit_q == u_mutant.err_limit_q);
    for (int i = 0; i < 3; i++) begin
      assert (!u_gold.valid_q[i] || u_gold.err_limit_stage_q[i] == u_mutant.err_limit_stage_q[i]);
    end
  end

endmodule
