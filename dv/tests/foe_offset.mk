TESTS += foe_offset foe_offset96
foe_offset_TOP := svl_foe
foe_offset_MODULE := test_foe_offset
foe_offset_PARAMS := P=32
foe_offset96_TOP := svl_foe
foe_offset96_MODULE := test_foe_offset
foe_offset96_PARAMS := P=96
