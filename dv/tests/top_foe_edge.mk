TESTS += top_foe_edge
top_foe_edge_TOP := svl_top
top_foe_edge_MODULE := test_top_foe_edge
top_foe_edge_PARAMS := P=32

LONG_TESTS += top_foe_edge96 top_foe_edge_sweep top_foe_edge_sweep96
top_foe_edge96_TOP := svl_top
top_foe_edge96_MODULE := test_top_foe_edge
top_foe_edge96_PARAMS := P=96
top_foe_edge_sweep_TOP := svl_top
top_foe_edge_sweep_MODULE := test_top_foe_edge_sweep
top_foe_edge_sweep_PARAMS := P=32
top_foe_edge_sweep96_TOP := svl_top
top_foe_edge_sweep96_MODULE := test_top_foe_edge_sweep
top_foe_edge_sweep96_PARAMS := P=96

# Seeds 1 to 16 at P = 32 and 1 to 8 at P = 96, both signs (long run)
.PHONY: foe-edge-sweep
foe-edge-sweep:
	FOE_EDGE_SEEDS=1-16 $(MAKE) sim-top_foe_edge_sweep
	FOE_EDGE_SEEDS=1-8 $(MAKE) sim-top_foe_edge_sweep96
