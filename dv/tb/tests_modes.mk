# top-level tests of tb_tests_modes.svh
TOP_TESTS +=
