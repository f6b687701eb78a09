# top-level tests of tb_tests_periph.svh
TOP_TESTS += \
	pause_flush \
	bypass \
	readback \
	irq_coalesce \
	stats \
	error_irq \
	frame_errors \
	sat_drop_unmapped \
	random_a \
	random_b \
	random_c \
	random_full \
	powerup_a \
	powerup_b \
	powerup_c \
	sat_overflow_loss \
	sat_overflow_rate
# these start the design from a random state drawn from their own seed
TOP_STATE_TESTS += powerup_a powerup_b powerup_c
