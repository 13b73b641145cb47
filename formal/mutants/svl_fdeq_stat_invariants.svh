// Every register but the block epoch, the ring distances, the dispersion tree
// and its output is equal in both copies. The epoch is compared only once a
// valid block has primed the modulation register. The dispersion registers
// are compared only beside a marked block, because no other block is queued.
// The top bit of the mutant's distances is the same in every lane after the
// first cycle, and each lane with it set adds -2^16 to the mutant's sums. Two
// delayed copies of that bit follow the sums down the tree.
logic lane_top;
logic top_q;
logic top_2_q;

assign lane_top = u_mutant.a_q[0][16];

always_ff @(posedge clk_i) begin
  top_q   <= lane_top;
  top_2_q <= top_q;
end

always_comb begin
  assert (!u_gold.primed_q || u_gold.epoch_q == u_mutant.epoch_q);
  for (int j = 0; j < 32; j++) begin
    assert (first || !u_gold.a_q[j][16]);
    assert (first || u_mutant.a_q[j][16] == lane_top);
    assert (!u_gold.mark_q[4] || u_gold.a_q[j][15:0] == u_mutant.a_q[j][15:0]);
  end
  for (int k = 0; k < 16; k++) begin
    assert (!u_gold.mark_q[5] || u_mutant.u_disp.g_stage[0].sum_q[k]
        == u_gold.u_disp.g_stage[0].sum_q[k] - ((k < 8 && top_q) ? 21'(4 << 16) : 21'(0)));
  end
  for (int k = 0; k < 4; k++) begin
    assert (!u_gold.mark_q[6] || u_mutant.u_disp.g_stage[1].sum_q[k]
        == u_gold.u_disp.g_stage[1].sum_q[k] - ((k < 2 && top_2_q) ? 21'(16 << 16) : 21'(0)));
  end
  assert (!u_gold.mark_q[7] || u_mutant.u_disp.g_stage[2].sum_q == u_gold.u_disp.g_stage[2].sum_q);
  assert (!u_gold.mark_q[8] || u_mutant.disp_q == u_gold.disp_q);
end
