# top-level tests of tb_tests_periph.svh
TOP_TESTS +=
