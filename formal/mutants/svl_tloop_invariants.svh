// Every register but the lock_off threshold and the lock detector's copies
// of it (block path and determinant path) is equal in both copies. The working threshold differs only until
// the first EB block loads it, and each copy down the detector's pipeline
// differs only beside an invalid block or window.
localparam int LOCK_STAGES = ($clog2(2 * P) + 1) / 2;  // adder tree of the lock detector
localparam int QUOT_STAGES = 17;  // one per quotient bit and the first
localparam int DET_STAGES = 9 + LOCK_STAGES;  // determinant terms behind their tag

always_comb begin
  assert (!u_gold.loop_loaded_q || u_gold.lock_off_q == u_mutant.lock_off_q);
  assert (!u_gold.u_lock.power_valid_q || u_gold.u_lock.power_tag_q == u_mutant.u_lock.power_tag_q);
  for (int s = 0; s < LOCK_STAGES; s++) begin
    assert (!u_gold.u_lock.u_mid_sum.valid_q[s]
        || u_gold.u_lock.u_mid_sum.tag_q[s] == u_mutant.u_lock.u_mid_sum.tag_q[s]);
  end
  for (int s = 0; s < DET_STAGES; s++) begin
    assert (!u_gold.u_lock.det_valid_q[s]
        || u_gold.u_lock.det_tag_q[s] == u_mutant.u_lock.det_tag_q[s]);
  end
  for (int i = 0; i < QUOT_STAGES; i++) begin
    assert (!u_gold.u_lock.div_valid_q[i]
        || u_gold.u_lock.limits_q[i] == u_mutant.u_lock.limits_q[i]);
  end
end
