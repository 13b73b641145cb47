TESTS += cd_sqnr
cd_sqnr_TOP := svl_cd
cd_sqnr_MODULE := test_cd_sqnr
cd_sqnr_PARAMS := P=32
