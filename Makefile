SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-print-directory

BUILD := build
PYTHON ?= python3
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(shell echo $$(( $(NPROC) < 8 ? $(NPROC) : 8 )))
MUTANT_TIMEOUT ?= 900

# verilator builds share the runtime and cocotb objects through ccache
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

.PHONY: all ci lint test elab measure mutants mutants-draw mutants-prove model coverage formal pnr synth sram clean

all: ci

# stop at the first failing check
ci:
	@$(MAKE) lint
	@$(MAKE) test
	@$(MAKE) elab
	@$(MAKE) coverage
	@$(MAKE) formal
	@$(MAKE) mutants
	@# CI reads the last line, so end on the pytest summary
	@tail -n 1 $(BUILD)/test.log

lint:
	@bash dv/scripts/lint.sh

# pytest exits 5 when it collects nothing, and that fails here as well. every simulation is
# built with coverage, and the stamp ties the data to this tree for make coverage. workers are
# handed one node at a time, so that they follow the order dv/conftest.py plans
test:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/coverage/report.py --build $(BUILD) --start
	@status=0; \
	CRO_BUILD=$(CURDIR)/$(BUILD) CRO_COVERAGE=1 $(PYTHON) -m pytest -n $(JOBS) --maxschedchunk 1 -q dv/tests \
		>$(BUILD)/test.log 2>&1 || status=$$?; \
	$(PYTHON) dv/coverage/report.py --build $(BUILD) --finish $$status; \
	grep -E '^(FAILED|ERROR) ' $(BUILD)/test.log || true; \
	if [[ $$status -eq 5 ]]; then echo "test: no tests collected, log in $(BUILD)/test.log"; \
	elif [[ $$status -ne 0 ]]; then echo "test: pytest exit $$status, log in $(BUILD)/test.log"; fi; \
	tail -n 1 $(BUILD)/test.log; \
	exit $$status

elab:
	@bash dv/scripts/elab.sh

# outside ci: the measured targets at full length, figures in $(BUILD)/results, and a test
# still marked as an expected failure fails here
MEASURED := test_line_rate test_line_rate_out_of_order test_block_fill \
	test_scattered_pool_single_connection

measure:
	@mkdir -p $(BUILD)
	@CRO_BUILD=$(CURDIR)/$(BUILD) CRO_MEASURE=1 $(PYTHON) -m pytest -n $(JOBS) -q --runxfail \
		$(addprefix dv/tests/top/test_top.py::,$(MEASURED)) \
		dv/tests/top/test_top_age.py::test_age_probe_race \
		dv/tests/top/test_top_pool.py::test_pool_race \
		dv/tests/top/test_top_stall.py::test_stall_random_1 \
		dv/tests/top/test_top_frag.py::test_frag_open_4096 \
		dv/tests/top/test_top_frag.py::test_frag_atomic \
		dv/tests/top/test_top_frag.py::test_frag_checksum \
		dv/tests/top/test_top_frag.py::test_frag_bridges_first_wins \
		dv/tests/top/test_top_frag.py::test_frag_bridges_last_wins \
		dv/tests/top/test_top_frag.py::test_frag_recreate_closed \
		dv/tests/top/test_top_frag.py::test_frag_recreate_in_line \
		dv/tests/top/test_top_mixed.py::test_mixed_plain \
		dv/tests/top/test_top_mixed.py::test_mixed_fragments \
		dv/tests/unit/lookup/test_lookup.py::test_table_fill

mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-draw:
	@[[ -n "$(UNIT)" && -n "$(COUNT)" ]] || { echo "usage: make mutants-draw UNIT=<unit> COUNT=<n> [SEED=<n>] [TEST=<pytest node>]"; exit 1; }
	@$(PYTHON) dv/mutants/draw.py --unit $(UNIT) --count $(COUNT) \
		$(if $(SEED),--seed $(SEED)) $(if $(TEST),--test $(TEST))

# eqy proof of a surviving mutant. make mutants re-runs it from the row's waiver
mutants-prove:
	@[[ -n "$(ID)" ]] || { echo "usage: make mutants-prove ID=<mutant id> [HARNESS=<file> NOMATCH=<nets> MERGE=<nets> DEPTH=<n>]"; exit 1; }
	@$(PYTHON) dv/mutants/prove.py $(ID) --jobs $(JOBS) $(if $(HARNESS),--harness $(HARNESS)) \
		$(if $(NOMATCH),--nomatch $(NOMATCH)) $(if $(MERGE),--merge $(MERGE)) $(if $(DEPTH),--depth $(DEPTH))

model:
	@[[ -f dv/murphi/run.sh ]] || { echo "model: dv/murphi/run.sh is missing"; exit 1; }
	@bash dv/murphi/run.sh

# line, branch and cover-point figures of the data from the last make test of this tree
coverage:
	@$(PYTHON) dv/coverage/report.py --build $(BUILD) --jobs $(JOBS)

# proofs on cro_buf at 16 numbers per kind and cro_seg at four segments, 8-bit sequence numbers
formal:
	@CRO_BUILD=$${CRO_BUILD:-$(CURDIR)/$(BUILD)} JOBS=$(JOBS) bash dv/formal/run.sh

# every unit laid out alone, smallest first; LAYOUTS="cro_age ..." runs some of
# them (and fails, because the rest is missing), PNR_JOBS runs layouts side by side
pnr:
	@CRO_BUILD=$${CRO_BUILD:-$(CURDIR)/$(BUILD)} CRO_PNR_LAYOUTS="$(LAYOUTS)" \
		CRO_PNR_JOBS="$(or $(PNR_JOBS),1)" bash syn/pnr.sh

# BLACKBOX="cro_fcache ..." leaves units out of synthesis and timing
synth:
	@CRO_BLACKBOX="$(BLACKBOX)" bash syn/synth.sh

# macro count of the elaborated design alone, no synthesis
sram:
	@bash syn/synth.sh sram

clean:
	rm -rf $(BUILD)
