# Etamine-QCS make targets

include tools/flow.mk

PYTHON ?= python3
BUILDS := large small
BUILD_DIR := build

.PHONY: all lint test elab clean $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	@echo "lint: $* build"
	cd rtl && $(LINT_VERILATOR) lint/waivers.vlt -f etq_$*.f
	cd rtl && $(LINT_SLANG) -f etq_$*.f

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "elab: $* build"
	@mkdir -p $(BUILD_DIR)/elab
	cd rtl && $(ELAB_CMD) -f etq_$*.f > ../$(BUILD_DIR)/elab/$*.log 2>&1 || { cat ../$(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD_DIR)/elab/$*.log

clean:
	rm -rf $(BUILD_DIR)
