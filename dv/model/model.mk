# Reference model sources and self-test
# The top-level harness fragment includes this file to link the model.

MODEL_DIR := dv/model
MODEL_SRCS := $(MODEL_DIR)/ol_model.cpp $(MODEL_DIR)/ol_predictors.cpp
MODEL_HDRS := $(MODEL_DIR)/ol_model.h $(MODEL_DIR)/ol_predictors.h
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror -I$(MODEL_DIR)

TEST_TARGETS += test-model
.PHONY: test-model

$(MODEL_BUILD)/selftest: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/ol_model_selftest.cpp
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) $(MODEL_DIR)/ol_model_selftest.cpp

test-model: $(MODEL_BUILD)/selftest
	$(MODEL_BUILD)/selftest
