# Babaco-NVMe build and test targets

SHELL := /bin/bash
PYTHON ?= python3
VENV ?= build/venv
VPY := $(VENV)/bin/python
BUILDS := default nopi nosgl nowrr
FILELIST := rtl/bnv_top.f
TOP := bnv_top

params_default :=
params_nopi := PI_EN=0
params_nosgl := SGL_EN=0
params_nowrr := WRR_EN=0

.PHONY: all lint elab test venv model clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VPY) -m pip install --quiet --upgrade pip
	$(VPY) -m pip install --quiet -r dv/requirements.txt
	touch $@

lint:
	@for b in $(BUILDS); do \
	  scripts/lint.sh $$b "$(params_$$b)" || exit 1; \
	done
	@echo "lint: $(words $(BUILDS)) builds clean"

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-%:
	@scripts/elab.sh $* "$(params_$*)"

test: venv
	$(VPY) -m pytest dv -v -p no:cacheprovider $(PYTEST_ARGS)

model:
	scripts/model.sh

clean:
	rm -rf build
