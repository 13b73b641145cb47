// Every register but the error limit and its stages is equal in both
// copies. The working limit differs only until the first load, and a stage
// differs only beside an invalid block.
always_comb begin
  assert (!u_gold.loaded_q || u_gold.err_limit_q == u_mutant.err_limit_q);
  for (int i = 0; i < 3; i++) begin
    assert (!u_gold.valid_q[i] || u_gold.err_limit_stage_q[i] == u_mutant.err_limit_stage_q[i]);
  end
end
