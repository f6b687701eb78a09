# top-level tests of tb_tests_perf.svh
TOP_TESTS +=
