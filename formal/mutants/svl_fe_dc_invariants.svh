// Every register but the step tag and the tree behind it is equal in both
// copies. The tag differs only while no block stands beside it, and a tree
// stage holds the same sum and tag wherever its block is valid.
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
