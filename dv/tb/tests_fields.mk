# top-level tests of tb_tests_fields.svh
TOP_TESTS += \
	fields_edges \
	fields_slots \
	fields_bits
