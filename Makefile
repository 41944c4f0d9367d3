# Etamine-QCS make targets

include tools/flow.mk
include tools/synth.mk
include tools/gatesim.mk
include tools/pnr.mk

PYTHON ?= python3
BUILD_DIR := build
BUILDS := large small dec_large dec_small
JOBS ?= $(shell nproc)
COVERAGE_JOBS ?= $(JOBS)
FORMAL_JOBS ?= 2

# Top module of each build, set as TOP_<build> where it is not etq_top
TOP_dec_large := etq_dec_top
TOP_dec_small := etq_dec_top
TOP = $(or $(TOP_$*),etq_top)

.PHONY: all lint test elab synth mutants coverage formal gatesim pnr pnr-report clean
.PHONY: $(foreach step,lint elab synth,$(BUILDS:%=$(step)-%))

all: lint test elab

lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	@echo "lint: $* build, top $(TOP)"
	cd rtl && $(LINT_VERILATOR) lint/waivers.vlt -f etq_$*.f
	cd rtl && $(LINT_SLANG) -f etq_$*.f

# Run the simulations, then the decoder model's own checks, failing if either fails
test:
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/test || status=1; \
	PYTHONPATH=dv $(PYTHON) -m pytest -q -p no:cacheprovider dv/dec_model || status=1; \
	exit $$status

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "elab: $* build, top $(TOP)"
	@mkdir -p $(BUILD_DIR)/elab
	cd rtl && $(ELAB_CMD) -f etq_$*.f > ../$(BUILD_DIR)/elab/$*.log 2>&1 || { cat ../$(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD_DIR)/elab/$*.log

synth: $(BUILDS:%=synth-%)

$(BUILDS:%=synth-%): synth-%:
	$(SYNTH_CMD) $* rtl/etq_$*.f $(BUILD_DIR)/synth/$*

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

formal:
	$(PYTHON) formal/run.py --build $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS)

# Run the listed entries on Verilator, then merge and check, failing if either fails
coverage:
	@rm -rf $(BUILD_DIR)/coverage/report
	@status=0; \
	$(PYTHON) dv/run_tests.py --sim verilator --build $(BUILD_DIR)/coverage/runs \
	  --list dv/coverage/runs.txt --jobs $(COVERAGE_JOBS) || status=1; \
	$(PYTHON) scripts/coverage.py --runs $(BUILD_DIR)/coverage/runs --expect dv/coverage/runs.txt \
	  --out $(BUILD_DIR)/coverage/report || status=1; \
	exit $$status

# Synthesize a small build unless its netlist is newer than every source, then run the
# gate-level tests of its top on it, or those whose names contain GATESIM_RUNS
GATESIM_BUILDS := small dec_small
GATESIM_SOURCES = $(wildcard rtl/*.sv rtl/*.f) formal/etq_sim.f \
                  $(addprefix formal/,$(shell sed 's,//.*,,' formal/etq_sim.f)) \
                  syn/etq.sdc syn/platform.mk $(wildcard tools/synth.*)

.PHONY: $(GATESIM_BUILDS:%=gatesim-%)

gatesim:
	@status=0; \
	for build in $(GATESIM_BUILDS); do \
	  $(MAKE) --no-print-directory gatesim-$$build || status=1; \
	done; \
	exit $$status

$(GATESIM_BUILDS:%=gatesim-%): gatesim-%:
	@if [ -f $(GATESIM_NETLIST) ] && [ -z "$$(find $(GATESIM_SOURCES) -newer $(GATESIM_NETLIST) | head -n 1)" ]; then \
	  echo "gatesim: reusing $(GATESIM_NETLIST), which is newer than every source"; \
	else \
	  echo "gatesim: synthesizing the $* build, since $(GATESIM_NETLIST) is missing or older than its sources"; \
	  $(GATESIM_SYNTH_CMD) || exit 1; \
	fi
	$(PYTHON) dv/gate/run_gate.py --netlist $(GATESIM_NETLIST) --design $(TOP) --file-list rtl/etq_$*.f \
	  --build $(BUILD_DIR)/gate$(if $(TOP_$*),/$*) --cells $(GATESIM_CELLS) $(GATESIM_SIM_ARGS:%=--sim-arg=%) \
	  $(if $(GATESIM_RUNS),--filter $(GATESIM_RUNS))

# Lay out and prove every unit, going on past a failed one, then fail if any failed
PNR_UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr_units.txt)

.PHONY: $(PNR_UNITS:%=pnr-%) $(PNR_UNITS:%=pnr-equiv-%)

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	  $(MAKE) --no-print-directory pnr-equiv-$$unit || status=1; \
	done; \
	$(PYTHON) scripts/pnr_report.py --equivalence --out $(BUILD_DIR)/pnr/summary.txt || status=1; \
	exit $$status

$(PNR_UNITS:%=pnr-%): pnr-%:
	$(PNR_CMD) $*
	$(PYTHON) scripts/pnr_report.py $*

$(PNR_UNITS:%=pnr-equiv-%): pnr-equiv-%:
	$(PNR_EQUIV_CMD) $*

pnr-report:
	$(PYTHON) scripts/pnr_report.py --equivalence --out $(BUILD_DIR)/pnr/summary.txt

clean:
	rm -rf $(BUILD_DIR)
