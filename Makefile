VENV   ?= .venv
PY     := $(VENV)/bin/python
JOBS   ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all venv lint test elab mutants formal model clean

all: lint test elab

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(PY) -m pip install -q -r dv/requirements.txt
	touch $@

lint:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/olm_top.f --top-module olm_top
	slang -q -F rtl/olm_top.f --top olm_top

test: venv
	$(PY) -m pytest -n $(JOBS) --dist loadfile $(PYTEST_ARGS) dv/tests

elab:
	yosys -q -s syn/elab.ys

mutants: venv
	$(PY) scripts/mutants.py run

formal:
	set -e; for f in formal/*/*.sby; do sby -f $$f; done

clean:
	rm -rf build
