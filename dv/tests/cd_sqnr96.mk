TESTS += cd_sqnr96
cd_sqnr96_TOP := svl_cd
cd_sqnr96_MODULE := test_cd_sqnr
cd_sqnr96_PARAMS := P=96
