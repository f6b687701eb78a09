# top-level tests of tb_tests_rotated.svh
TOP_TESTS += \
	rotated_sizes \
	rotated_alternate \
	rotated_pairing \
	rotated_count \
	rotated_reset \
	rotated_sat \
	rotated_basis \
	input_rate_rotated
