# Vulpecula-TRG checks and builds

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR ?= build
BUILDS := large small
SIM ?= verilator
TEST_OPT ?= -O1
JOBS ?= 2
LONG_TIMEOUT ?= 14400
UNITS := vt_in vt_trk vt_l2 vt_acd vt_menu vt_ro vt_pu vt_time vt_evt vt_cfg vt_regs vt_mon vt_cal vt_spw vt_rmap
PNR_UNITS ?= $(UNITS)
SYNTH_TOP ?= vt_top
MACRO_MODELS := $(sort $(wildcard rtl/asap7/*.sv))

include tools/tools.mk

# Top of a build's lint and design check: vt_top once its list holds it, else every
# module file of the list (set in the shell as $$tops)
TOPS_OF_LIST = if grep -qx 'rtl/vt_top.sv' "$$list"; then tops=vt_top; else \
  tops=$$(grep '\.sv$$' "$$list" | grep -v -e '/vt_pkg\.sv$$' $(1) | xargs -n1 basename | \
  sed 's/\.sv$$//'); fi

VERILATOR_LINT = verilator --lint-only -Wall lint/verilator.vlt
SLANG_LINT = slang -q -Wextra -Werror -f lint/slang.f
FORMAT_CHECK = verible-verilog-format --verify --inplace

.PHONY: help lint test long elab synth mutants formal model coverage pnr clean

help:
	@echo "make lint      format check, Verilator -Wall and slang on both builds"
	@echo "make test      model self-test and dv/tests.list (SIM=verilator, or the team simulator by name)"
	@echo "make long      long throughput and commit runs of dv/long.list, outside CI"
	@echo "make elab      design rule check of both builds at elaboration"
	@echo "make synth     synthesis of the large build and of each unit at the slow corner"
	@echo "make mutants   run the mutant table against its tests"
	@echo "make formal    proofs of the switch timing, the event streams and the tick counter"
	@echo "make model     model check of the SpaceWire link rules, outside CI"
	@echo "make coverage  RTL line, branch and cover point coverage of every test (90%)"
	@echo "make pnr       layout, equivalence and netlist runs (small build whole, large build by unit)"

lint:
	@mkdir -p $(BUILD_DIR)/lint
	@passed=0; failed=0; \
	if $(FORMAT_CHECK) rtl/*.sv rtl/asap7/*.sv > $(BUILD_DIR)/lint/format.log 2>&1; then \
	  echo "format: clean"; passed=$$((passed + 1)); \
	else \
	  echo "format: FAILED, these files need verible-verilog-format"; cat $(BUILD_DIR)/lint/format.log; \
	  failed=$$((failed + 1)); \
	fi; \
	for build in $(BUILDS); do \
	  list=rtl/vt_$$build.f; $(call TOPS_OF_LIST); \
	  for top in $$tops; do \
	    log=$(BUILD_DIR)/lint/$$build-$$top.log; \
	    if $(VERILATOR_LINT) -f $$list --top-module $$top > $$log 2>&1 && \
	       $(SLANG_LINT) -f $$list --top $$top >> $$log 2>&1; then \
	      echo "lint $$build $$top: clean"; passed=$$((passed + 1)); \
	    else \
	      echo "lint $$build $$top: FAILED"; grep -E -A3 'Warning|Error|error|warning' $$log | head -40; \
	      failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "lint: $$passed passed, $$failed failed"; test $$failed -eq 0

# Verilator builds the tests' models with coverage on, so make coverage reuses them
test:
	@$(if $(filter verilator,$(SIM)),,$(if $(SIM_CMD_$(SIM)),,echo "unknown simulator $(SIM)"; exit 1;)) \
	dv/run_tests --selftest --opt=$(TEST_OPT) --work $(BUILD_DIR)/test$(if $(filter verilator,$(SIM)), --jobs $(JOBS) --coverage \
	  --results $(BUILD_DIR)/test/results.json,-$(SIM) \
	  --jobs $(SIM_JOBS_$(SIM)) --sim-cmd '$(SIM_CMD_$(SIM))')

long:
	@dv/run_tests --list dv/long.list --opt=$(TEST_OPT) --work $(BUILD_DIR)/long --jobs $(JOBS) \
	  --timeout $(LONG_TIMEOUT) --progress

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@passed=0; failed=0; \
	for build in $(BUILDS); do \
	  list=rtl/vt_$$build.f; $(call TOPS_OF_LIST,-e '^rtl/asap7/'); \
	  files=$(BUILD_DIR)/elab/$$build.f; grep -v '^rtl/asap7/' $$list > $$files; \
	  for top in $$tops; do \
	    log=$(BUILD_DIR)/elab/$$build-$$top.log; \
	    if $(ELAB_CMD) > $$log 2>&1; then \
	      echo "elab $$build $$top: clean"; passed=$$((passed + 1)); \
	    else \
	      echo "elab $$build $$top: FAILED"; tail -20 $$log; failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "elab: $$passed passed, $$failed failed"; test $$failed -eq 0

synth:
	@$(SYNTH_CMD) $(BUILD_DIR)/synth $(SYNTH_TOP) rtl/vt_large.f syn/vt_top.sdc syn/vt_unit.sdc $(UNITS)

mutants:
	@dv/mutants/mutants run --opt=$(TEST_OPT) --jobs $(JOBS) --work $(BUILD_DIR)/mutants \
	  --times $(BUILD_DIR)/test/results.json

formal:
	@formal/run --work $(BUILD_DIR)/formal

model:
	@formal/spw_model --work $(BUILD_DIR)/model

# Set COVERAGE_FLAGS=--no-run to report on the data of the last make test instead of running again
coverage:
	@dv/coverage --opt=$(TEST_OPT) --jobs $(JOBS) --work $(BUILD_DIR)/test $(COVERAGE_FLAGS)

# The small build runs beside the large build's units, with its log shown when both are done
pnr:
	@status=0; start=$$SECONDS; mkdir -p $(BUILD_DIR)/pnr; \
	$(PNR_CMD) $(BUILD_DIR)/pnr small > $(BUILD_DIR)/pnr/small.log 2>&1 & small=$$!; \
	$(PNR_CMD) $(BUILD_DIR)/pnr large $(PNR_UNITS) || status=1; \
	wait $$small || status=1; \
	cat $(BUILD_DIR)/pnr/small.log; \
	tclsh syn/signoff.tcl $(BUILD_DIR)/pnr small $(PNR_UNITS) || status=1; \
	echo "pnr: run time $$(( (SECONDS - start) / 60 )) min"; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/test $(BUILD_DIR)/test-* $(BUILD_DIR)/long $(BUILD_DIR)/elab \
	  $(BUILD_DIR)/synth $(BUILD_DIR)/mutants $(BUILD_DIR)/formal $(BUILD_DIR)/pnr
