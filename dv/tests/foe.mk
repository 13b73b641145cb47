TESTS += foe foe96
foe_TOP := svl_foe
foe_MODULE := test_foe
foe_PARAMS := P=32
foe96_TOP := svl_foe
foe96_MODULE := test_foe
foe96_PARAMS := P=96
