# Transaction-level model, its self-test and the accuracy run

BUILD ?= build
PYTHON ?= python3
MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_SRCS := $(MODEL_DIR)/tcj_model.cpp $(MODEL_DIR)/tcj_evgen.cpp $(MODEL_DIR)/tcj_dump.cpp
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_OUT)/%.o,$(MODEL_SRCS))
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Wpedantic -Werror -I$(MODEL_DIR)

# The accuracy run takes about a minute at this size
ACCURACY_EVENTS ?= 2000
ACCURACY_DUMP := $(MODEL_OUT)/accuracy.dump
MODEL_SELF_EVENTS ?= 300
MODEL_SELF_DUMP := $(MODEL_OUT)/model_self.dump

UNIT_TESTS += test-model
TOP_TESTS += accuracy
.PHONY: test-model accuracy

$(MODEL_OUT)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -c -o $@ $<

$(MODEL_OUT)/test_model $(MODEL_OUT)/model_dump: $(MODEL_OUT)/%: $(MODEL_OUT)/%.o $(MODEL_OBJS)
	$(CXX) -o $@ $^

# Check the model, then check it against the NumPy and SciPy models
test-model: $(MODEL_OUT)/test_model $(MODEL_OUT)/model_dump
	$(MODEL_OUT)/test_model
	@rm -f $(MODEL_SELF_DUMP)
	$(MODEL_OUT)/model_dump $(MODEL_SELF_EVENTS) 1 $(MODEL_SELF_DUMP)
	@status=0; \
	$(PYTHON) dv/py/tcj_accuracy.py $(MODEL_SELF_DUMP) || status=1; \
	$(PYTHON) dv/py/tcj_jet_scipy.py $(MODEL_SELF_DUMP) || status=1; \
	echo "test-model: $$( [ $$status -eq 0 ] && echo PASS || echo FAIL )"; \
	exit $$status

# Measure the accuracy targets on the RTL of the default build
accuracy: $(BUILD)/top-default/Vtcj_tb
	@mkdir -p $(MODEL_OUT)
	@rm -f $(ACCURACY_DUMP)
	$(BUILD)/top-default/Vtcj_tb +test=accuracy +seed=1 +events=$(ACCURACY_EVENTS) +dump=$(ACCURACY_DUMP)
	@status=0; \
	$(PYTHON) dv/py/tcj_accuracy.py $(ACCURACY_DUMP) || status=1; \
	$(PYTHON) dv/py/tcj_jet_scipy.py $(ACCURACY_DUMP) || status=1; \
	echo "accuracy: $$( [ $$status -eq 0 ] && echo PASS || echo FAIL )"; \
	exit $$status
