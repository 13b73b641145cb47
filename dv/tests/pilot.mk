TESTS += pilot pilot96
pilot_TOP := svl_pilot
pilot_MODULE := test_pilot
pilot_PARAMS := P=32
pilot96_TOP := svl_pilot
pilot96_MODULE := test_pilot
pilot96_PARAMS := P=96
