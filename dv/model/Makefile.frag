MODEL_BUILD ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror

# SELF-TEST
$(MODEL_BUILD)/test_model: dv/model/test_model.c dv/model/dvr_model.c dv/model/dvr_model.h
	mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ dv/model/test_model.c dv/model/dvr_model.c

.PHONY: test-model
test-model: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model
