# top-level tests of tb_tests_perf.svh
TOP_TESTS += \
	hazard_share \
	input_rate \
	input_rate_memory \
	input_rate_onepass \
	input_rate_short \
	throughput
