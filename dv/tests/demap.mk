TESTS += demap demap96
demap_TOP := svl_demap
demap_MODULE := test_demap
demap_PARAMS := P=32
demap96_TOP := svl_demap
demap96_MODULE := test_demap
demap96_PARAMS := P=96
