# Arezzo-NFC build and test

BUILD      ?= build
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
PYTEST     := $(PYTHON) -m pytest -v -p no:cacheprovider
export ANF_BUILD_DIR := $(abspath $(BUILD))

# Compiler cache for the C++ of every Verilator build, used when ccache is installed
export OBJCACHE          := $(shell command -v ccache)
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := include_file_mtime,include_file_ctime,pch_defines,time_macros

# Every unit runs its planted faults in CI
MUTANT_UNITS   := cmdq,map,alloc,dsched,chan,ldpc,enc,bf,stage,regs,ms,recov,gc

# SYNCASYNCNET: assertions sample the asynchronous reset in disable iff.
# PINCONNECTEMPTY: unused outputs of the shared FIFO and slice are left open by name.
VERILATOR_LINT := verilator --lint-only -Wall -Wno-SYNCASYNCNET -Wno-PINCONNECTEMPTY
SLANG          := slang -Werror --quiet

.PHONY: all lint elab test long stream-full bf-stream ms-long fer model mutants mutants-all synth pnr clean

all: lint elab test

lint:
	@echo "lint: verilator, full size"
	$(VERILATOR_LINT) -f rtl/anf_top.f --top-module anf_top
	@echo "lint: verilator, CI size"
	$(VERILATOR_LINT) -f rtl/anf_top_ci.f --top-module anf_top_ci
	@echo "lint: slang, full size"
	$(SLANG) -f rtl/anf_top.f --top anf_top
	@echo "lint: slang, CI size"
	$(SLANG) -f rtl/anf_top_ci.f --top anf_top_ci

elab:
	@mkdir -p $(BUILD)/elab
	bash scripts/elab.sh rtl/anf_top_ci.f anf_top_ci $(BUILD)/elab
	bash scripts/elab.sh rtl/anf_top.f anf_top $(BUILD)/elab

# Tests marked long run only from their own targets below
test:
	$(PYTEST) -n $(JOBS) --maxschedchunk 2 --durations=15 -m "not long" dv

# Long runs outside CI
long:
	$(PYTEST) -s -m long dv

stream-full:
	$(PYTEST) -s -m long dv/tests/test_stream_full.py

bf-stream:
	$(PYTEST) -s -m long dv/unit/bf -k test_bf_full

ms-long:
	$(PYTEST) -s -m long dv/unit/ms

fer:
	$(PYTHON) dv/models/fer.py

model:
	bash dv/murphi/run.sh $(BUILD)/murphi

# Coverage of rtl/ from the whole suite, with the plan's cover points bound into the top
.PHONY: coverage
COVERAGE_MIN ?= 90
COVERAGE_ENFORCE ?= 1
# The report is written even when a test fails, and the target then fails
coverage:
	rm -rf $(BUILD)/coverage/data
	mkdir -p $(BUILD)/coverage/data
	status=0; \
	ANF_BUILD_DIR=$(abspath $(BUILD))/coverage ANF_COVERAGE_DIR=$(abspath $(BUILD))/coverage/data \
		$(PYTEST) -n $(JOBS) --maxschedchunk 2 --durations=15 -m "not long" dv || status=$$?; \
	$(PYTHON) scripts/coverage.py --data $(BUILD)/coverage/data --report $(BUILD)/coverage/report \
		--minimum $(COVERAGE_MIN) $(if $(filter 0,$(COVERAGE_ENFORCE)),--lines-report-only) || status=1; \
	exit $$status

# CI leaves out the waived survivors, which make mutants-all still runs
mutants:
	$(PYTHON) scripts/mutants.py run --build $(abspath $(BUILD))/mutants --units $(MUTANT_UNITS) --jobs $(JOBS) --skip-waived

mutants-all:
	$(PYTHON) scripts/mutants.py run --build $(abspath $(BUILD))/mutants --units $(MUTANT_UNITS) --jobs $(JOBS)

synth:
	bash syn/synth_top.sh $(BUILD)/synth

pnr:
	bash syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

.PHONY: netlist-xreset netlist-rw
PNR_UNITS ?= anf_recov anf_bf anf_enc anf_chan anf_gc_move anf_recov_rebuild anf_gc \
	anf_regs anf_dsched anf_map anf_stage anf_alloc anf_cmdq anf_dec_arb anf_read_arb
PNR_CHAN := $(BUILD)/pnr/anf_chan/results/asap7/anf_chan/base

netlist-xreset:
	set -e; for unit in $(PNR_UNITS); do \
		netlists=$(BUILD)/pnr/$$unit/results/asap7/$$unit/base; \
		$(PYTHON) dv/netlist/gate_sim.py xreset --top $$unit --netlist $$netlists/1_2_yosys.v --build $(BUILD)/gate/$${unit}_synth; \
		$(PYTHON) dv/netlist/gate_sim.py xreset --top $$unit --netlist $$netlists/6_final.v --build $(BUILD)/gate/$${unit}_routed; \
	done

netlist-rw:
	$(PYTHON) dv/netlist/gate_sim.py rw --netlist $(PNR_CHAN)/1_2_yosys.v --build $(BUILD)/gate/rw

clean:
	rm -rf $(BUILD)

# SymbiYosys proofs at small sizes
.PHONY: formal formal-deep
formal:
	bash dv/formal/run.sh $(BUILD)/formal ci

# Larger sizes outside CI: 8 commit slots
formal-deep:
	bash dv/formal/run.sh $(BUILD)/formal-deep deep

# Full-size release runs outside CI, one instance with GC and a pair behind the LPN router side by side
.PHONY: release
release:
	$(PYTEST) -n 2 -m long dv/tests/test_release.py
