TESTS += demap_scale demap_scale96
demap_scale_TOP := svl_demap
demap_scale_MODULE := test_demap_scale
demap_scale_PARAMS := P=32
demap_scale96_TOP := svl_demap
demap_scale96_MODULE := test_demap_scale
demap_scale96_PARAMS := P=96
demap_scale_RANDOM_INIT := 1
