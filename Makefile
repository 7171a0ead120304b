# Ithaca-HSIC build and verification targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP_LIST := rtl/ith_payload_top.f
LIST_FILES := $(sort $(wildcard rtl/ith_*.f))

# Verilator's builds go through ccache where it is installed. The mutants and
# the two builds of a bench differ in few files, and every build compiles the
# same runtime, so most objects come from the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all lint test test-unit test-model test-regs test-streams-large coverage elab formal mutants synth synth-top pnr gate clean

all: lint test elab

# Verilator -Wall and slang on every shipped file list, one list a job
lint:
	printf '%s\n' $(LIST_FILES) | xargs -P $(JOBS) -n 1 scripts/lint.sh

# unit and top-level benches from dv/tests.list, the model's own tests, the
# register header check; COVERAGE=1 adds the coverage figures, with the runs of
# dv/coverage/plain.list built without coverage
test:
ifdef COVERAGE
	scripts/coverage.py -j $(JOBS)
else
	scripts/run_tests.sh -j $(JOBS)
endif

# the same suite with every run built for line and cover-point coverage, the
# runs of dv/coverage/plain.list too, then the merged figures per unit against
# 90% (dv/coverage/ holds the exclusions)
coverage:
	COVERAGE_EVERY_RUN=1 scripts/coverage.py -j $(JOBS)

test-unit-%:
	scripts/run_unit.sh $* $(or $(SEED),1)

# four streams at one sample per clock at W up to 256 and NB up to 64, twelve
# segments each with the steady-state checks of streams_sustained, outside CI
test-streams-large:
	SIM_ARGS=+test=streams_97_large scripts/run_unit.sh top 1

test-model:
	cd dv/model && python3 -m pytest -q tests

test-regs:
	python3 dv/regs/check_regs.py

# Yosys with read_slang on the whole design, both variants one after the
# other (about 3 GB each, and CI runs the step beside the test builds)
elab:
	scripts/elab.sh $(TOP_LIST) ith_payload_top
	scripts/elab.sh rtl/ith_archive_top.f ith_archive_top

# SymbiYosys proofs under dv/formal (engines and times in dv/formal/README.md)
formal:
	scripts/formal.sh $(if $(FORMAL_JOBS),-j $(FORMAL_JOBS))

# synthesis and slow-corner timing of every unit, outside CI (syn/README.md)
synth:
	BUILD_DIR=$(abspath $(BUILD)) scripts/synth.sh

synth-%:
	BUILD_DIR=$(abspath $(BUILD)) scripts/synth.sh $*

# both tops whole, hierarchical, one after the other, about two hours and
# 9 GB each
synth-top:
	SYNTH_HIERARCHICAL=1 BUILD_DIR=$(abspath $(BUILD)) scripts/synth.sh ith_payload_top ith_archive_top

# layout of every unit whole, or of the runs named by PNR_RUNS (a comma list),
# outside CI (syn/README.md)
pnr:
	PNR_RUNS=$(PNR_RUNS) BUILD_DIR=$(abspath $(BUILD)) scripts/pnr.sh

# reset X check of the synthesized units that drive the top's control outputs,
# and the packet test of a reduced top (dv/gate/README.md)
gate:
	BUILD_DIR=$(abspath $(BUILD)) dv/gate/run.sh

# one-line RTL faults of dv/mutants/table.tsv, each against its test
mutants:
	python3 scripts/mutants.py run -j $(JOBS)

clean:
	rm -rf $(BUILD)
