# Eder-QRS reference model

MODEL_DIR := dv/model
MODEL_SRCS := $(MODEL_DIR)/eqr_model.c $(MODEL_DIR)/eqr_model_dsp.c $(MODEL_DIR)/eqr_model_window.c \
	$(MODEL_DIR)/eqr_model_seq.c $(MODEL_DIR)/eqr_model_link.c \
	$(MODEL_DIR)/eqr_model_capture.c
MODEL_HDRS := $(MODEL_DIR)/eqr_model.h $(MODEL_DIR)/eqr_dpi.h
MODEL_CFLAGS := -std=c11 -O2 -Wall -Wextra -I$(MODEL_DIR) \
	-DEQR_NUM_TONES=$(NUM_TONES) -DEQR_MAX_WINDOW=$(MAX_WINDOW) -DEQR_NUM_PEERS=$(NUM_PEERS)
MODEL_BUILD := $(BUILD)/model/$(NUM_TONES)_$(MAX_WINDOW)_$(NUM_PEERS)

.PHONY: model-test

$(MODEL_BUILD)/test_model: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/test_model.c sw/eqr_regs.h
	@mkdir -p $(MODEL_BUILD)
	gcc $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SRCS) -lm

model-test: $(MODEL_BUILD)/test_model
	@echo "model-test: build $(NUM_TONES)_$(MAX_WINDOW)_$(NUM_PEERS)"
	@$(MODEL_BUILD)/test_model
