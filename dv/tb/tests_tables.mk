# top-level tests of tb_tests_tables.svh
TOP_TESTS += \
	tables_wrap \
	tables_wrap_streams \
	tables_wrap_sat \
	tables_wrap_columns \
	tables_bits_limit \
	tables_edges
