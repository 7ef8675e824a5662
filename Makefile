VENV   ?= .venv
PY     := $(VENV)/bin/python
JOBS   ?= $(shell nproc)
export TMPDIR ?= /tmp

# verilator's generated makefiles put OBJCACHE before every compile, so that the runtime library
# and the unchanged parts of a model are compiled once for all testbenches and mutants
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

.PHONY: all venv lint test release-tests model-reduced elab coverage mutants formal model accuracy kbest-eval synth pnr abstract gate gate-regs gate-top clean

all: lint test elab

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(PY) -m pip install -q -r dv/requirements.txt
	touch $@

lint:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/olm_top.f --top-module olm_top
	slang -q -F rtl/olm_top.f --top olm_top

# The model's own tests run again at CFG_REDUCED, in one process, because the accuracy tests
# spread their groups over every core themselves. Those that read no configuration run once.
# A --junitxml=FILE run gets their results in FILE.
JUNIT_XML     = $(patsubst --junitxml=%,%,$(filter --junitxml=%,$(PYTEST_ARGS)))
REDUCED_XML   = $(addsuffix -reduced.xml,$(basename $(JUNIT_XML)))
REDUCED_ARGS  = $(filter-out --junitxml=%,$(PYTEST_ARGS)) \
                $(if $(JUNIT_XML),--junitxml=$(REDUCED_XML) --junit-prefix=CFG_REDUCED \
                -o junit_suite_name=CFG_REDUCED)
MODEL_REDUCED = rm -f $(REDUCED_XML); \
                OLM_CFG=CFG_REDUCED $(PY) -m pytest -m "not config_free" $(REDUCED_ARGS) dv/tests/model; \
                reduced=$$?; \
                $(if $(JUNIT_XML),$(PY) scripts/junit_merge.py $(JUNIT_XML) $(REDUCED_XML) || reduced=1;)

# every simulation test is handed out on its own, in the order that dv/tests/conftest.py sets
DIST = --dist loadgroup --no-loadscope-reorder

# the full-carrier runs but one are left to release-tests
CI_TESTS = -m "not release"

test: venv
	$(PY) -m pytest -n $(JOBS) $(DIST) $(CI_TESTS) $(PYTEST_ARGS) dv/tests; tests=$$?; \
	$(MODEL_REDUCED) \
	[ $$tests -eq 0 ] && [ $$reduced -eq 0 ]

release-tests: venv
	$(PY) -m pytest -n $(JOBS) $(DIST) -m release $(PYTEST_ARGS) dv/tests

model-reduced: venv
	$(MODEL_REDUCED) exit $$reduced

elab:
	mkdir -p build
	yosys -q -s syn/elab.ys

COVERAGE_TESTS ?= dv/tests

# the whole test set runs on the coverage builds, and a failing test still leaves a summary
coverage: venv
	rm -rf build/coverage
	OLM_COVERAGE=$(CURDIR)/build/coverage/data $(PY) -m pytest -n $(JOBS) $(DIST) $(CI_TESTS) \
	  $(PYTEST_ARGS) $(COVERAGE_TESTS); tests=$$?; \
	$(MODEL_REDUCED) \
	$(PY) scripts/coverage.py build/coverage/data build/coverage; summary=$$?; \
	if [ $$tests -ne 0 ] || [ $$reduced -ne 0 ]; then echo "coverage: test runs failed"; fi; \
	[ $$tests -eq 0 ] && [ $$reduced -eq 0 ] && [ $$summary -eq 0 ]

mutants: venv
	$(PY) scripts/mutants.py run

accuracy: venv
	PYTHONPATH=dv/model $(PY) -m olm_model.accuracy --groups 1000 --check
	PYTHONPATH=dv/model $(PY) -m olm_model.accuracy --direction dl --groups 1000 --check
	PYTHONPATH=dv/model $(PY) -m olm_model.accuracy --groups 10000 --kinds los_spread colocated_spread
	PYTHONPATH=dv/model $(PY) -m olm_model.kbest_accuracy --check

kbest-eval: venv
	PYTHONPATH=dv/model $(PY) -m olm_model.kbest_eval --check

# Every sby task and every partition of the eqy runs of the mutant table share one pool of $(JOBS)
# jobs through make's jobserver. The eqy runs of one unit go one after another in one target, and
# the units side by side. The rows of the units in EQY_APART (olm_kbest) take several minutes each
# and hold little memory, so each is a target of its own. The rows in EQY_SHARED compare olm_kbest
# with the same cut and sections, so they are proved in one target, which proves the partitions
# that they have in common once. The eqy runs start first and the sequencer's proofs next, because
# the eqy runs and the dl_cover task are the longest, so that the shorter tasks fill the end. -k
# lets every proof finish and report when another one fails.
EQUIVALENT  := $(shell awk -F'\t' '$$9 ~ /^proved equivalent by eqy/ {print $$1}' dv/mutants/table.tsv)
EQY_APART   := kbest
EQY_SHARED  := M61 M67
EQY_UNITS   := $(filter-out $(EQY_APART),$(shell awk -F'\t' '$$9 ~ /^proved equivalent by eqy/ {print $$2}' dv/mutants/table.tsv | sort -u))
EQY_ROWS    := $(filter-out $(EQY_SHARED),$(shell awk -F'\t' '$$9 ~ /^proved equivalent by eqy/ && $$2 ~ /^($(subst $() ,|,$(EQY_APART)))$$/ {print $$1}' dv/mutants/table.tsv))
FIRST_PROOF := formal/seq/olm_seq.sby
PROOFS      := $(wildcard formal/*/*.sby)
FORMAL_RUNS := eqy-shared $(EQY_ROWS:%=eqy/%) $(EQY_UNITS:%=eqy-unit/%) sby/$(FIRST_PROOF) \
               $(addprefix sby/,$(filter-out $(FIRST_PROOF),$(PROOFS)))

# a proof of the mutant table counts only while its eqy config still fails a pair that differs
FORMAL_RUNS += eqy-check

formal: venv
	$(MAKE) -k -j $(JOBS) $(FORMAL_RUNS)

.PHONY: $(PROOFS:%=sby/%) $(EQUIVALENT:%=eqy/%) $(EQY_UNITS:%=eqy-unit/%) eqy-shared
$(PROOFS:%=sby/%): sby/%:
	+sby -f $*
$(EQUIVALENT:%=eqy/%): eqy/%:
	+$(PY) scripts/mutants.py prove --only $*
$(EQY_UNITS:%=eqy-unit/%): eqy-unit/%:
	+$(PY) scripts/mutants.py prove --units $*
eqy-shared:
	+$(PY) scripts/mutants.py prove --only $(EQY_SHARED)

.PHONY: eqy-check
eqy-check:
	TMPDIR=/tmp $(PY) scripts/mutants.py check

DESIGN_TOP ?= olm_top
PNR_TOP    ?= olm_regs
NUM_CORES  ?= 4
FLOW_HOME  ?= /opt/orfs/flow
ORFS        = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              NUM_CORES=$(NUM_CORES) TMPDIR=/tmp

FLOW_VARIANT ?= base
SYN_WORK      = $(CURDIR)/build/syn/$(DESIGN_TOP)

# The flow's synth target is stopped at the netlist and the report runs in OpenSTA alone,
# because OpenROAD builds a flat database of the whole block, which does not fit in memory.
# Hardened blocks are synthesized with their parent here, and are macros only in make pnr.
synth:
	$(ORFS) DESIGN_TOP=$(DESIGN_TOP) WORK_HOME=$(SYN_WORK) OLM_BLOCKS= \
	  $(SYN_WORK)/results/asap7/$(DESIGN_TOP)/$(FLOW_VARIANT)/1_2_yosys.v
	$(ORFS) DESIGN_TOP=$(DESIGN_TOP) WORK_HOME=$(SYN_WORK) OLM_BLOCKS= run \
	  OPENROAD_EXE=$(shell command -v sta) RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
	  RUN_LOG_NAME_STEM=olm_timing_wc

pnr:
	$(ORFS) DESIGN_TOP=$(PNR_TOP) WORK_HOME=$(CURDIR)/build/pnr/$(PNR_TOP) finish
	python3 syn/layout_summary.py build/pnr/$(PNR_TOP) $(PNR_TOP) $(FLOW_VARIANT)

# LEF and Liberty views of a routed block, for the parents that place it as a macro
abstract:
	$(ORFS) DESIGN_TOP=$(PNR_TOP) WORK_HOME=$(CURDIR)/build/pnr/$(PNR_TOP) generate_abstract

GATE_TOP     ?= olm_regs
GATE_NETLIST ?= build/pnr/$(GATE_TOP)/results/asap7/$(GATE_TOP)/$(FLOW_VARIANT)/6_final.v
REGS_NETLIST ?= build/pnr/olm_regs/results/asap7/olm_regs/$(FLOW_VARIANT)/6_final.v

# Outputs read only with their valid, or at a fixed latency after a request, are not checked.
# Event payloads are named by field, and scripts/gate_sim.py takes their bits from the RTL.
GATE_DATA_olm_seq     = free_hslot gram_cmd inv_cmd wf_cmd \
                        evt.dir evt.group evt.latency evt.pivot evt.timeout
GATE_DATA_olm_alloc   = ce_rsp ul_rsp dl_rsp
GATE_DATA_olm_hbuf    = rd0_rsp_data rd1_rsp_data
GATE_DATA_olm_gram    = a
GATE_DATA_olm_wstore  = pf_row
GATE_DATA_olm_ulapply = evt.drop_slot evt.drop_symbol evt.drop_subc
GATE_DATA_olm_dlapply = occ
GATE_DATA_olm_inv_out = ainv
GATE_DATA_olm_inv_pivot = r r_ctx r_row
GATE_DATA_olm_ingress = ul_beat ul_slot ce_alloc_req ul_alloc_req dl_alloc_req dl_beat \
                        hbuf_wr_addr hbuf_wr_data job dl_slot srs \
                        evt.ce_cause evt.ce_group evt.ce_dir \
                        evt.dl_ov_slot evt.dl_ov_symbol evt.dl_ov_subc
GATE_DATA            ?= $(GATE_DATA_$(GATE_TOP))

# the routed netlists of the hardened blocks of a parent, as block:variant
GATE_BLOCKS_olm_gram    = olm_cmul3:base
GATE_BLOCKS_olm_ulapply = olm_cmul3:base
GATE_BLOCKS_olm_dlapply = olm_cmul3:base
GATE_BLOCKS_olm_inv     = olm_inv_lane:base
GATE_BLOCKS_olm_wform   = olm_cmul3:coef
GATE_BLOCKS            ?= $(GATE_BLOCKS_$(GATE_TOP))
block_netlist = build/pnr/$(1)/results/asap7/$(1)/$(2)/6_final.v

gate: venv
	$(PY) scripts/gate_sim.py reset $(GATE_NETLIST) $(GATE_TOP) --work build/gate/$(GATE_TOP) \
	  $(if $(strip $(GATE_DATA)),--data $(GATE_DATA)) \
	  $(if $(strip $(VERILOG_TOP_PARAMS)),--params $(VERILOG_TOP_PARAMS)) \
	  $(if $(strip $(GATE_BLOCKS)),--blocks $(foreach block,$(GATE_BLOCKS),$(call block_netlist,$(word 1,$(subst :, ,$(block))),$(word 2,$(subst :, ,$(block))))))

# counter_saturates forces an RTL counter by its name, which the netlist does not have
gate-regs: venv
	$(PY) scripts/gate_sim.py test $(REGS_NETLIST) --toplevel olm_regs_tb \
	  --sources rtl/common/olm_pkg.sv rtl/common/olm_ram_pkg.sv rtl/common/olm_ram_1r1w.sv rtl/alloc/olm_alloc_pkg.sv \
	  rtl/alloc/olm_alloc_slots.sv rtl/alloc/olm_alloc_reader.sv rtl/alloc/olm_alloc.sv \
	  dv/tests/regs/olm_regs_tb.sv \
	  --test-module regs_tb --test-dir dv/tests/regs --exclude counter_saturates \
	  --work build/gate/regs_tb

# the synthesized olm_top of the reduced configuration is the testbench top itself
TOP_NETLIST ?= build/syn/olm_top/results/asap7/olm_top/reduced/1_2_yosys.v

gate-top: venv
	$(PY) scripts/gate_sim.py test $(TOP_NETLIST) --toplevel olm_top \
	  --test-module top_gate_cocotb --test-dir dv/tests/top --env OLM_CFG=CFG_REDUCED \
	  --work build/gate/top

clean:
	rm -rf build
