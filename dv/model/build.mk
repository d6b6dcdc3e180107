# Reference model self-test

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRC := $(MODEL_DIR)/emb_model.cpp
MODEL_HDR := $(MODEL_DIR)/emb_model.h

$(MODEL_BUILD)/model_selftest: $(MODEL_DIR)/model_selftest.cpp $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(CXX) $(CXXFLAGS_TB) -Wall -Wextra -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/model_selftest.cpp $(MODEL_SRC)

.PHONY: test-model
test-model: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest

TEST_TARGETS += test-model
