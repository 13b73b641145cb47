TESTS += cd cd96
cd_TOP := svl_cd
cd_MODULE := test_cd
cd_PARAMS := P=32
cd_RANDOM_INIT := 1
cd96_TOP := svl_cd
cd96_MODULE := test_cd
cd96_PARAMS := P=96
cd96_RANDOM_INIT := 1
