TESTS += cd_wrap cd_wrap96
cd_wrap_TOP := svl_cd
cd_wrap_MODULE := test_cd_wrap
cd_wrap_PARAMS := P=32
cd_wrap96_TOP := svl_cd
cd_wrap96_MODULE := test_cd_wrap
cd_wrap96_PARAMS := P=96
