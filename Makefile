# Babaco-NVMe build and test targets

SHELL := /bin/bash
PYTHON ?= python3
VENV ?= build/venv
VPY := $(VENV)/bin/python
BUILDS := default nopi nosgl nowrr layout
include syn/sizes.mk
NPROC := $(shell nproc)
TEST_JOBS ?= $(NPROC)

# Cache compiled simulator objects, so that a mutant build compiles only the
# few files that its changed line touches. Verilator compiles every file
# against a precompiled header, which ccache takes only with this sloppiness
# and -fpch-preprocess (dv/tests/test_top.py)
export OBJCACHE := $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath build/ccache)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
FILELIST := rtl/bnv_top.f
TOP := bnv_top

params_default :=
params_nopi := PI_EN=0
params_nosgl := SGL_EN=0
params_nowrr := WRR_EN=0
params_layout := $(BNV_LAYOUT_TOP_PARAMS)

.PHONY: all lint elab top-build test coverage venv model mutants mutants-unit mutants-top clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VPY) -m pip install --quiet --upgrade pip
	$(VPY) -m pip install --quiet -r dv/requirements.txt
	touch $@

lint: $(addprefix lint-,$(BUILDS))
	@echo "lint: $(words $(BUILDS)) builds clean"

lint-%:
	@scripts/lint.sh $* "$(params_$*)"

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-%:
	@scripts/elab.sh $* "$(params_$*)"

# The top-level builds are instrumented for coverage unless COVERAGE=0. The
# mutant runs build without coverage and without C++ optimization, because a
# mutant's build costs more than the one test that it runs
COVERAGE ?= 1
# Coverage targets that are missed and listed in doc/known_issues.rst
COVERAGE_KNOWN_MISS ?=

# Build the default top-level testbench with every core, so that the tests
# that follow find it built
top-build: venv
	BNV_COVERAGE=$(COVERAGE) BNV_BUILD_JOBS=$(NPROC) $(VPY) -c "import sys; sys.path.insert(0, 'dv/tests'); import test_top; test_top.build('default')"

# Load groups hand the first test of the list to each worker, then keep two
# more queued on each. Work stealing would queue the long tests that lead the
# list behind each other on one worker
test: venv
	rm -rf build/coverage
	BNV_COVERAGE=$(COVERAGE) $(VPY) -m pytest dv -v -p no:cacheprovider -n $(TEST_JOBS) --dist loadgroup $(PYTEST_ARGS)

coverage: venv
	$(VPY) scripts/coverage.py --known-miss "$(COVERAGE_KNOWN_MISS)"

model:
	scripts/model.sh

# Units whose own testbench catches their mutants, and units caught at the
# top level with one top-level build per mutant
MUTANT_UNIT_UNITS := walk,dma,buf,trk,pi
MUTANT_TOP_UNITS := regs,arb,cmd,sched,cpl,exc
MUTANT_JOBS ?= $(shell echo $$(( $(NPROC) > 3 ? $(NPROC) / 2 : 1 )))

mutants: venv
	BNV_COVERAGE=0 BNV_QUICK_BUILD=1 PATH=$(abspath $(VENV))/bin:$$PATH $(VPY) scripts/mutants_run.py --units $(MUTANT_UNIT_UNITS),$(MUTANT_TOP_UNITS) --jobs $(MUTANT_JOBS)

mutants-unit: venv
	BNV_COVERAGE=0 BNV_QUICK_BUILD=1 PATH=$(abspath $(VENV))/bin:$$PATH $(VPY) scripts/mutants_run.py --units $(MUTANT_UNIT_UNITS) --jobs $(MUTANT_JOBS)

mutants-top: venv
	BNV_COVERAGE=0 BNV_QUICK_BUILD=1 PATH=$(abspath $(VENV))/bin:$$PATH $(VPY) scripts/mutants_run.py --units $(MUTANT_TOP_UNITS) --jobs $(MUTANT_JOBS)

clean:
	rm -rf build

.PHONY: synth pnr gls

synth:
	syn/synth.sh

pnr:
	syn/pnr.sh

gls: venv
	$(VPY) syn/gls.py

.PHONY: formal

formal:
	scripts/formal.sh
