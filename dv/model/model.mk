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

# Accuracy bound on the committed path, outside CI
# The trace-driven run reuses the model's pick and training rules at the design's sizes (design)
# and at idealized ones (ideal), and prints both beside the figures of the last make perf.
BOUND_PROGRAMS := shortloop lockloop interp tree sort fir hash loops recurse dense straddle qmac
BOUND_CONFIGS := design ideal

$(MODEL_BUILD)/bound: $(MODEL_DIR)/ol_bound.cpp $(MODEL_SRCS) $(MODEL_HDRS) dv/tb/tb_program.cpp \
  dv/tb/tb_program.h dv/tb/tb_env.h
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -Idv/tb -o $@ $(MODEL_DIR)/ol_bound.cpp $(MODEL_SRCS) dv/tb/tb_program.cpp

.PHONY: perf-bound
perf-bound: $(MODEL_BUILD)/bound $(call PROG_OUTPUTS,$(BOUND_PROGRAMS))
	$(MODEL_BUILD)/bound --logs $(HARNESS_LOGS) --top 10 $(addprefix --config ,$(BOUND_CONFIGS)) \
	  $(addprefix $(PROG_BUILD)/,$(BOUND_PROGRAMS))
