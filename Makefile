# Pyracantha-RF

include builds.mk

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

# Lint and elaborate the shipped builds and the proof build of each block
CHECK_BUILDS := $(sort $(BUILDS) proof)
REN_CHECK_BUILDS := $(sort $(REN_BUILDS) ren_proof)

VERILATOR_LINT := verilator --lint-only -Wall --quiet --default-language 1364-2005 \
  -Irtl rtl/lint.vlt -f rtl/pyr.f --top-module pyr_top
SLANG_LINT := slang --std 1364-2005 -Irtl -Werror -q -f rtl/pyr.f --top pyr_top
REN_VERILATOR_LINT := verilator --lint-only -Wall --quiet --default-language 1364-2005 \
  -Irtl rtl/lint.vlt -f rtl/pyr_rename.f --top-module pyr_rename
REN_SLANG_LINT := slang --std 1364-2005 -Irtl -Werror -q -f rtl/pyr_rename.f --top pyr_rename

ELAB_DIR := build/elab

# The scheduler loops over entry pairs and over every tag, which passes the
# default unroll limit of the Yosys slang frontend (4000) at full size.
UNROLL_LIMIT := 100000

# proc leaves a latch on every loop variable and function local that is
# assigned under a condition. Such latches drive nothing, so opt_clean runs
# before the latch check and removes only them.

# Yosys splits its command line on spaces and double quotes only, so the
# shell escape in front of a sized value is removed for it.
yosys_options = $(subst \',',$(BUILD_$(1)))

.PHONY: help lint elab test coverage coverage-report $(addprefix lint-,$(CHECK_BUILDS)) \
  $(addprefix elab-,$(CHECK_BUILDS)) $(addprefix lint-,$(REN_CHECK_BUILDS)) \
  $(addprefix elab-,$(REN_CHECK_BUILDS))

help:
	@echo "make lint     Verilator -Wall and slang on every build"
	@echo "make elab     Yosys elaboration, no latch, loop, undriven or multiply driven net"
	@echo "make test     unit and top-level tests (dv/run_tests.sh), COVERAGE=1 to collect coverage"
	@echo "make coverage make test COVERAGE=1, then the coverage report"
	@echo "make mutants  one-line RTL faults, each against its own test"
	@echo "make formal   SymbiYosys proofs at the proof build"
	@echo "make synth    OpenROAD flow synthesis and slow-corner timing of a block"
	@echo "              (BLOCK=regfile, the default, or rename), or of one unit with"
	@echo "              UNIT=module (NUM_CORES, default 2)"
	@echo "make pnr      layout through routing of the reduced register file with gate-level"
	@echo "              checks, of BLOCK=rename, or of one unit at default size with UNIT=module"
	@echo "make lint-B   lint one build, B in: $(CHECK_BUILDS) $(REN_CHECK_BUILDS)"
	@echo "make elab-B   elaborate one build"

lint: $(addprefix lint-,$(CHECK_BUILDS) $(REN_CHECK_BUILDS))
	@echo "lint: all builds clean"

$(addprefix lint-,$(CHECK_BUILDS)): lint-%:
	@echo "lint $*: verilator"
	@start=$$SECONDS; $(VERILATOR_LINT) $(BUILD_$*); \
	echo "lint $*: slang"; \
	$(SLANG_LINT) $(BUILD_$*); \
	echo "lint $*: clean in $$((SECONDS - start)) s"

$(addprefix lint-,$(REN_CHECK_BUILDS)): lint-%:
	@echo "lint $*: verilator"
	@start=$$SECONDS; $(REN_VERILATOR_LINT) $(BUILD_$*); \
	echo "lint $*: slang"; \
	$(REN_SLANG_LINT) $(BUILD_$*); \
	echo "lint $*: clean in $$((SECONDS - start)) s"

elab: $(addprefix elab-,$(CHECK_BUILDS) $(REN_CHECK_BUILDS))
	@echo "elab: all builds clean"

$(addprefix elab-,$(CHECK_BUILDS)): ELAB_LIST := rtl/pyr.f
$(addprefix elab-,$(CHECK_BUILDS)): ELAB_TOP := pyr_top
$(addprefix elab-,$(REN_CHECK_BUILDS)): ELAB_LIST := rtl/pyr_rename.f
$(addprefix elab-,$(REN_CHECK_BUILDS)): ELAB_TOP := pyr_rename
$(addprefix elab-,$(CHECK_BUILDS) $(REN_CHECK_BUILDS)): elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab $*: yosys"
	@start=$$SECONDS; TMPDIR=/tmp yosys -q -l $(ELAB_DIR)/$*.log -p " \
	  read_slang --std 1364-2005 --unroll-limit=$(UNROLL_LIMIT) -Irtl -f $(ELAB_LIST) --top $(ELAB_TOP) \
	    $(call yosys_options,$*); \
	  hierarchy -check -top $(ELAB_TOP); \
	  proc; \
	  opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; \
	  opt_clean; \
	  check -assert"; \
	echo "elab $*: clean in $$((SECONDS - start)) s"

# Tests run with the jobs of this make when it has -j, and two at a time
# otherwise. COVERAGE=1 builds the models of COVERAGE_BUILDS with line, branch
# and user coverage.
TEST_OUT := build/tests
COVERAGE ?= 0

test:
	+bash dv/run_tests.sh --out $(TEST_OUT) $(if $(filter 1,$(COVERAGE)),--coverage)

# Coverage of the top-level test runs, merged over the coverage builds of each
# block
coverage:
	+@status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=$$?; \
	  $(MAKE) --no-print-directory coverage-report && exit $$status

# Data files of a list of builds. The rename data is taken out of the register
# file's, because a register file build name can end a rename build name
# (default in ren_default).
coverage_data = $(sort $(foreach build,$(1),$(wildcard $(TEST_OUT)/coverage/*_$(build)_*.dat)))
REN_COVERAGE_DATA = $(call coverage_data,$(REN_COVERAGE_BUILDS))
COVERAGE_DATA = $(filter-out $(REN_COVERAGE_DATA),$(call coverage_data,$(COVERAGE_BUILDS)))
REN_COVERAGE_OPTIONS := --files rtl/pyr_rename.f --exclusions dv/rename/coverage/exclusions.tsv \
  --cover dv/rename/coverage/pyr_ren_cover.sv

# Report each block against its own limits, then both on the last line, which
# fails when either report fails
coverage_summary = sed -nE 's/^coverage: (PASS|FAIL) (.*)$$/\1 (\2)/p' $(1) | tail -n 1

coverage-report:
	@mkdir -p $(TEST_OUT)/coverage-report $(TEST_OUT)/ren-coverage-report
	@status=0; \
	echo "coverage: register file"; \
	python3 dv/coverage/report.py --builds "$(COVERAGE_BUILDS)" --out $(TEST_OUT)/coverage-report \
	  $(COVERAGE_DATA) | tee $(TEST_OUT)/coverage-report/run.log || status=1; \
	echo "coverage: rename engine"; \
	python3 dv/coverage/report.py $(REN_COVERAGE_OPTIONS) --builds "$(REN_COVERAGE_BUILDS)" \
	  --out $(TEST_OUT)/ren-coverage-report $(REN_COVERAGE_DATA) \
	  | tee $(TEST_OUT)/ren-coverage-report/run.log || status=1; \
	regfile=$$($(call coverage_summary,$(TEST_OUT)/coverage-report/run.log)); \
	rename=$$($(call coverage_summary,$(TEST_OUT)/ren-coverage-report/run.log)); \
	result=PASS; [ $$status -eq 0 ] || result=FAIL; \
	echo "coverage: $$result register file $${regfile:-FAIL (no result)}," \
	  "rename engine $${rename:-FAIL (no result)}"; \
	exit $$status

# Deliberate one-line RTL faults, each run against its own test, two side by side
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	bash dv/mutants/run.sh -j $(MUTANT_JOBS)

# SymbiYosys proofs at the proof build
.PHONY: formal
formal:
	bash formal/run_formal.sh

# Synthesis and slow-corner timing on ASAP7, of one unit or a whole block. BLOCK
# is regfile (pyr_top, the default) or rename (pyr_rename), and a unit picks
# its own block.
UNIT ?=
BLOCK ?=
NUM_CORES ?= 2

.PHONY: synth
synth:
	BLOCK=$(BLOCK) NUM_CORES=$(NUM_CORES) bash syn/synth.sh $(UNIT)

# Layout on ASAP7 through routing, of the reduced register file with gate-level
# checks, of the rename engine or of one unit
.PHONY: pnr
pnr:
	BLOCK=$(BLOCK) NUM_CORES=$(NUM_CORES) bash syn/pnr.sh $(UNIT)
