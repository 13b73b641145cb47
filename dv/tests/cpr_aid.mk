TESTS += cpr_aid cpr_aid96
cpr_aid_TOP := svl_cpr
cpr_aid_MODULE := test_cpr_aid
cpr_aid_PARAMS := P=32
cpr_aid96_TOP := svl_cpr
cpr_aid96_MODULE := test_cpr_aid
cpr_aid96_PARAMS := P=96
