# top-level tests of tb_tests_modes.svh
TOP_TESTS += \
	modes_psk \
	modes_qam \
	modes_s2_tiles \
	modes_subslots \
	modes_alternate \
	modes_budget \
	modes_llr_edges \
	modes_bch_edges \
	modes_pairs \
	modes_parity
