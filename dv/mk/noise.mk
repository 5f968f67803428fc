# noise statistics and thermal-asperity detection: models and top-level tests

TESTS += noise_model

.PHONY: test-noise_model

# the models alone: constant tables, the double-precision estimate on a known predictor,
# and the bit-exact statistics settling next to it on synthetic sectors
test-noise_model:
	@mkdir -p $(BUILD)/noise
	$(CC) -O2 -Wall -Wextra -std=gnu11 -Idv/model -o $(BUILD)/noise/noise_model_check dv/tb/noise_model_check.c \
		dv/model/noise_stats.c dv/model/noise_double.c -lm
	$(BUILD)/noise/noise_model_check
