# top-level tests of tb_tests_last_pass.svh
TOP_TESTS += \
	last_pass_memory \
	last_pass_sat \
	last_pass_converged \
	last_pass_behind \
	last_pass_table
