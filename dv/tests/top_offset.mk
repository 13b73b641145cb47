TESTS += top_offset top_offset96 top_offset_qam
top_offset_TOP := svl_top
top_offset_MODULE := test_top_offset
top_offset_PARAMS := P=32
top_offset96_TOP := svl_top
top_offset96_MODULE := test_top_offset96
top_offset96_PARAMS := P=96
top_offset_qam_TOP := svl_top
top_offset_qam_MODULE := test_top_offset_qam
top_offset_qam_PARAMS := P=32

# 16QAM capture search over the offset grid, one run per offset and sign
LONG_TESTS += top_offset_qam_search
top_offset_qam_search_TOP := svl_top
top_offset_qam_search_MODULE := test_top_offset_qam_search
top_offset_qam_search_PARAMS := P=32
