// Every register but the block epoch is equal in both copies. The epoch is
// compared only once a valid block has primed the modulation register.
always_comb begin
  assert (!u_gold.primed_q || u_gold.epoch_q == u_mutant.epoch_q);
end
