TESTS += pilot_sync pilot_sync96
pilot_sync_TOP := svl_pilot
pilot_sync_MODULE := test_pilot_sync
pilot_sync_PARAMS := P=32
pilot_sync96_TOP := svl_pilot
pilot_sync96_MODULE := test_pilot_sync
pilot_sync96_PARAMS := P=96
pilot_sync_RANDOM_INIT := 1
