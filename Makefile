# ============================================================================
# Makefile : lint, test, coverage, proofs, models and synthesis
# ============================================================================

SHELL       := /bin/bash
BUILD       ?= build
BUILDS      := large small
JOBS        ?= 2

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# Verilator's C++ goes through ccache when it is installed. Paths are taken
# relative to the repository so that mutant copies share the cache entries.
CCACHE_BIN  := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE_BIN),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(abspath $(BUILD)/ccache)
export CCACHE_BASEDIR ?= $(abspath .)
export CCACHE_NOHASHDIR = 1
endif

# Top verilations in mutant copies take the same locks as the tree's own
export DV_LOCKS       ?= $(abspath $(BUILD)/locks)

# ----------------------------------------------------------------------------
# Unit tests that run in CI
# ----------------------------------------------------------------------------
UNIT_TESTS  := lib regs port tracker tag fill nt far model

.PHONY: all ci ci-build ci-checks lint format-check test elab model formal mutants synth pnr area gates clean \
        test-top test-long unit-model dv-build coverage

all: lint test elab

# CI runs in two steps, each under one job server of JOBS slots, and -k
# keeps every failure in the output. The top-level builds and the proofs
# go first. The top-level runs, the mutants and the other checks follow,
# longest first. In one step, make would pass over the runs and mutants
# while their builds ran and start them after every unit test, so the
# longest runs would come last.
ci:
	@status=0; \
	$(MAKE) -k -j $(JOBS) ci-build || status=1; \
	$(MAKE) -k -j $(JOBS) ci-checks DV_BUILT= || status=1; \
	exit $$status

ci-build: dv-build formal

ci-checks: test-top mutants $(addprefix unit-,$(UNIT_TESTS)) lint elab coverage

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS)) format-check

# Every RTL file must already be in the Verible format. The include files
# are left out, because the formatter drops the aligned columns of defines.
VERIBLE_FORMAT ?= verible-verilog-format
RTL_SOURCES    := $(sort $(wildcard rtl/*/*.v rtl/*/*.sv))

format-check:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; \
	for file in $(RTL_SOURCES); do \
	    $(VERIBLE_FORMAT) --verify "$$file" > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; status=1; }; \
	done; \
	exit $$status

lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module gk_slc \
	    rtl/lint/waivers.vlt -f rtl/gk_slc_$*.f
	$(SLANG) --top gk_slc -q -Wextra -Werror -f rtl/gk_slc_$*.f

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: $(addprefix unit-,$(UNIT_TESTS)) test-top

unit-model:
	bash dv/model/test/run.sh

unit-%:
	bash dv/unit/run.sh $*

# Both top-level testbenches, built once for the runs and the mutants. The
# second step of CI sets DV_BUILT empty, because a target that waits for
# the build would be started last.
DV_BUILT ?= dv-build

dv-build:
	+@$(MAKE) --no-print-directory -f dv/dv.mk DV_JOBS=$(JOBS) dv-build

test-top: $(DV_BUILT)
	+bash dv/run_tests.sh -j $(JOBS)

# Longer runs, extra seeds and large-build repeats of the runs in CI
test-long: dv-build
	+bash dv/run_tests.sh -j $(JOBS) -l dv/tests/list_long.txt

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	bash syn/elab.sh $*

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
model:
	bash model/run.sh

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The top-level runs of make test leave one coverage data file each, and the
# report merges them. It fails below the line or branch target or when a
# cover point of the test plan is never hit.
coverage: test-top
	python3 dv/coverage/report.py --build $(BUILD)

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# Every formal/<unit>/run.sh is one job, and each prints a PASS or FAIL line
# per property
FORMAL_UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard formal/*/run.sh))))

formal: $(addprefix formal-,$(FORMAL_UNITS))
	@[ -n "$(FORMAL_UNITS)" ] || { echo "formal: no formal/*/run.sh found"; exit 1; }

formal-%:
	bash formal/$*/run.sh

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# The top-level builds go first so that the mutated tops hit ccache
mutants: $(DV_BUILT)
	+JOBS=$(JOBS) bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
synth:
	bash syn/synth.sh

# Cells, flop bits and macros per unit and per child module, from a
# generic Yosys synthesis that keeps the hierarchy (outside CI)
area:
	bash syn/area.sh

# Layout of the units in PNR_UNITS, one after another, then one summary
# row per unit. syn/pnr_check.sh first confirms that every module of the
# small build lies in a listed unit. A failed unit does not stop the next
# one, so the summary shows every unit, and any failure fails the target.
# Each unit's old report is removed first, so a unit that stops early
# cannot be summarized from an earlier run. PNR_DRY=echo prints the runs
# without starting them.
PNR_UNITS ?= syn/pnr_units.txt
PNR_CORES ?= 4
PNR_DRY   ?=

pnr:
	@bash syn/pnr_check.sh $(PNR_UNITS) || exit 1; \
	runs=$$(python3 syn/pnr_summary.py --units $(PNR_UNITS) --runs) || { echo "$$runs"; exit 1; }; \
	status=0; \
	while read -r run unit params util; do \
	    [ "$$params" = "-" ] && params=""; \
	    [ "$$util" = "-" ] && util=""; \
	    $(PNR_DRY) rm -f "build/syn/small_pnr/$$run/pnr_report.txt"; \
	    $(PNR_DRY) env GK_RUN="$$run" GK_TOP="$$unit" GK_PARAMS="$$params" GK_UTIL="$$util" NUM_CORES=$(PNR_CORES) \
	        bash syn/pnr.sh finish < /dev/null || status=1; \
	done <<< "$$runs"; \
	$(PNR_DRY) python3 syn/pnr_summary.py --units $(PNR_UNITS) || status=1; \
	exit $$status

# Unit netlists from reset out of X in Icarus and in the top-level
# testbench (outside CI)
gates:
	JOBS=$(JOBS) bash dv/gates/run.sh

clean:
	rm -rf $(BUILD)
