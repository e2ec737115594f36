# Transaction-level model, its self-test and the accuracy run

BUILD ?= build
MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_SRCS := $(MODEL_DIR)/tcj_model.cpp $(MODEL_DIR)/tcj_evgen.cpp $(MODEL_DIR)/tcj_dump.cpp
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Wpedantic -Werror -I$(MODEL_DIR)

UNIT_TESTS += test-model
.PHONY: test-model accuracy

$(MODEL_OUT)/test_model: $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/test_model.cpp
	mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SRCS)

test-model: $(MODEL_OUT)/test_model
	$(MODEL_OUT)/test_model
