# Tisdale-CJT build and test entry points

SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

.PHONY: all lint test elab unit-tests top-tests clean
all: lint elab test

# Unit testbenches add themselves to UNIT_TESTS
UNIT_TESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))

unit-tests: $(UNIT_TESTS)

clean:
	rm -rf $(BUILD)
