// Miter of svl_tloop against a mutated copy of it, from reset.
module svl_tloop_miter
  import svl_pkg::*;
#(
    parameter  int P  = 32,
    localparam int EP = 2 * P
) (
    input logic                 held_i,           // tied off by the task
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 restart_i,
    input cfg_tl_t              cfg_i,
    input smp_t        [EP-1:0] cd_x_i,
    input smp_t        [EP-1:0] cd_y_i,
    input side_t                cd_side_i,
    input smp_t        [EP-1:0] eb_x_i,
    input smp_t        [EP-1:0] eb_y_i,
    input side_t                eb_side_i,
    input logic                 eb_parity_i,
    input logic signed [  15:0] centroid_i,
    input logic                 centroid_valid_i
);

  localparam int LOCK_STAGES = ($clog2(EP) + 1) / 2;  // adder tree of the lock detector
  localparam int QUOT_STAGES = 17;  // one per quotient bit and the first

  logic [NCO_FRAC_W-1:0] gold_nco_delta, mutant_nco_delta;
  logic gold_nco_load, mutant_nco_load;
  logic [NCO_FRAC_W:0] gold_nco_phase, mutant_nco_phase;
  stat_tl_t gold_stat, mutant_stat;

  svl_tloop #(
      .P(P)
  ) u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .cfg_i           (cfg_i),
      .cd_x_i          (cd_x_i),
      .cd_y_i          (cd_y_i),
      .cd_side_i       (cd_side_i),
      .eb_x_i          (eb_x_i),
      .eb_y_i          (eb_y_i),
      .eb_side_i       (eb_side_i),
      .eb_parity_i     (eb_parity_i),
      .centroid_i      (centroid_i),
      .centroid_valid_i(centroid_valid_i),
      .nco_delta_o     (gold_nco_delta),
      .nco_load_o      (gold_nco_load),
      .nco_phase_o     (gold_nco_phase),
      .stat_o          (gold_stat)
  );

  svl_tloop_mutant #(
      .P(P)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .cfg_i           (cfg_i),
      .cd_x_i          (cd_x_i),
      .cd_y_i          (cd_y_i),
      .cd_side_i       (cd_side_i),
      .eb_x_i          (eb_x_i),
      .eb_y_i          (eb_y_i),
      .eb_side_i       (eb_side_i),
      .eb_parity_i     (eb_parity_i),
      .centroid_i      (centroid_i),
      .centroid_valid_i(centroid_valid_i),
      .nco_delta_o     (mutant_nco_delta),
      .nco_load_o      (mutant_nco_load),
      .nco_phase_o     (mutant_nco_phase),
      .stat_o          (mutant_stat)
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
    assert (gold_nco_delta == mutant_nco_delta);
    assert (gold_nco_load == mutant_nco_load);
    assert (gold_nco_phase == mutant_nco_phase);
    assert (gold_stat == mutant_stat);
  end

  // REGISTERS
  // Every register but the lock_off threshold and the lock detector's copies
  // of it is equal in both copies. The working threshold differs only until
  // the first EB block loads it, and each copy down the detector's pipeline
  // differs only beside an invalid block or window.
  `include "correspondence.svh"

  always_comb begin
    assert (!u_gold.loop_loaded_q || u_gold.lock_off_q == u_mutant.lock_off_q);
    assert (!u_gold.u_lock.power_valid_q || u_gold.u_lock.power_tag_q == u_mutant.u_lock.power_tag_q);
    for (int s = 0; s < LOCK_STAGES; s++) begin
      assert (!u_gold.u_lock.u_mid_sum.valid_q[s]
          || u_gold.u_lock.u_mid_sum.tag_q[s] == u_mutant.u_lock.u_mid_sum.tag_q[s]);
    end
    for (int i = 0; i < QUOT_STAGES; i++) begin
      assert (!u_gold.u_lock.div_valid_q[i]
          || u_gold.u_lock.limits_q[i] == u_mutant.u_lock.limits_q[i]);
    end
  end

endmodule
