ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

include $(ROOT)/tools/tools.mk
include $(ROOT)/formal/formal.mk

PYTHON ?= $(if $(wildcard $(ROOT)/build/venv/bin/python),$(ROOT)/build/venv/bin/python,python3)
export PYTHON

# every dv/unit/<name>/ and dv/top/<name>/ with tb_<name>.sv and files.f is a test
TEST_DIRS := $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f dv/top/*/files.f))
TEST_DIRS := $(foreach d,$(TEST_DIRS),$(if $(wildcard $(d)/tb_$(notdir $(d)).sv),$(d)))
TESTS := $(notdir $(TEST_DIRS))
UNIT_TESTS := $(notdir $(filter dv/unit/%,$(TEST_DIRS)))
TOP_TESTS := $(notdir $(filter dv/top/%,$(TEST_DIRS)))
test_dir = $(filter %/$(1),$(TEST_DIRS))

MUTANT_TABLE := dv/mutants.tsv

# synthesis and timing at the slow corner of ASAP7 (RVT cells), whole design and unit by unit
SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_SLOW_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(sort $(wildcard $(SYN_LIB_DIR)/fakeram7_*.lib $(SYN_LIB_DIR)/fakeregfile_*.lib))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC := syn/csh_gnss.sdc
SYN_LIST := rtl/csh_gnss_large.f
SYN_UNITS := csh_corr_lane csh_code_gen csh_loop_engine csh_lock_cn0 csh_dump_mgr csh_ring_dma csh_acq_search \
  csh_acq csh_mitigation csh_host_if csh_band_if csh_timebase csh_chan_mgr csh_update_arb
SYN_TOPS := csh_gnss $(SYN_UNITS)

.PHONY: all ci lint test test-times elab synth pnr mutants coverage venv clean list-tests $(addprefix test-,$(TESTS))

all: ci

# every step runs even after a failure, and the test count closes the output
ci:
	@lint=passed; test=passed; elab=passed; mutants=passed; \
	$(MAKE) --no-print-directory lint || lint=FAILED; \
	$(MAKE) --no-print-directory test || test=FAILED; \
	$(MAKE) --no-print-directory elab || elab=FAILED; \
	if [ -f $(MUTANT_TABLE) ]; then $(MAKE) --no-print-directory mutants || mutants=FAILED; \
	else mutants="not run, no $(MUTANT_TABLE) yet"; fi; \
	echo "ci: lint $$lint, test $$test, elab $$elab, mutants $$mutants"; \
	$(PYTHON) scripts/test_summary.py --closing-only --simulators "$(SIM)" --results $(TEST_RESULTS); \
	[ $$lint$$test$$elab = passedpassedpassed ] && case "$$mutants" in FAILED) exit 1;; esac

lint:
	@$(PYTHON) scripts/rtl_check.py lint

elab:
	@ELAB="$(ELAB)" $(PYTHON) scripts/rtl_check.py elab

# make test runs every test in the simulator and every unit test in Verilator too; the
# top-level tests run in Verilator under make coverage, because each takes minutes to build
# and several times its simulator time to run there. make test-<name> runs one test in the
# simulator alone, and SIMULATOR=verilator (or the simulator's name) chooses one for either
SIMULATORS := $(if $(SIMULATOR),$(SIMULATOR),$(SIM) verilator)
ONE_SIMULATOR := $(if $(SIMULATOR),$(SIMULATOR),$(SIM))
TEST_RESULTS = $(if $(SIMULATOR),$(call result_files,$(TESTS),$(SIMULATOR)),\
  $(call result_files,$(TESTS),$(SIM)) $(call result_files,$(UNIT_TESTS),verilator))
result_files = $(foreach s,$(2),$(addprefix build/test/,$(addsuffix $(if $(filter verilator,$(s)),/verilator)/result,$(1))))

# results are rebuilt on every call, so a test always runs against the current tree
build/test/%/result: FORCE
	@$(PYTHON) scripts/run_test.py $(call test_dir,$*) $(SIM)

build/test/%/verilator/result: FORCE
	@$(PYTHON) scripts/run_test.py $(call test_dir,$*) verilator

# make starts the runs in the order of this list, so the longest runs go first by the expected
# seconds in dv/test_times.txt and the cores finish together; a run the list lacks goes first of all
TEST_TIMES := dv/test_times.txt
TIMED_RESULTS := $(foreach r,$(shell awk '!/^\#/ && NF == 2 {print $$2, $$1}' $(TEST_TIMES) | sort -g -r | cut -d' ' -f2),\
  build/test/$(r)/result)
longest_first = $(filter-out $(TIMED_RESULTS),$(1)) $(filter $(1),$(TIMED_RESULTS))

test: $(call longest_first,$(TEST_RESULTS))
	@$(PYTHON) scripts/test_summary.py --simulators "$(SIM)" --results $(TEST_RESULTS)

# dv/test_times.txt from the results of the last make test
test-times:
	@$(PYTHON) scripts/test_summary.py --write-times $(TEST_TIMES) --simulators "$(SIM)" --results $(TEST_RESULTS)

$(addprefix test-,$(TESTS)): test-%: FORCE
	@$(MAKE) --no-print-directory $(call result_files,$*,$(ONE_SIMULATOR))
	@$(PYTHON) scripts/test_summary.py --simulators "$(ONE_SIMULATOR)" $*

list-tests:
	@for t in $(TESTS); do echo $$t; done

mutants:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) $(MUTANT_ARGS)

# every test run under Verilator, then their line and branch coverage merged, summary in build/coverage
coverage: $(call result_files,$(TESTS),verilator)
	@$(PYTHON) scripts/coverage.py $(TESTS)

# every top is built even after a failure; the summary fails on any failed run or missed clock
synth:
	@export SYN_SLOW_LIBS="$(SYN_SLOW_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_DONT_USE="$(SYN_DONT_USE)"; \
	for top in $(SYN_TOPS); do \
	  $(SYNTH_RUN) $(ROOT) build/syn/$$top $$top $(SYN_SDC) $(SYN_LIST); \
	done; \
	$(PYTHON) $(SYNTH_SUMMARY) build/syn $(SYN_TOPS)

# layout of every run of syn/layout/runs.txt (PNR_RUNS picks some), one after another and each
# to the end even after a failure; the summary fails on any failed run or missing figure
PNR_RUN_FILE := syn/layout/runs.txt
PNR_RUNS ?= $(shell awk '{ sub(/\#.*/, "") } NF { print $$1 }' $(PNR_RUN_FILE))
NUM_CORES ?= 3

pnr:
	@export SYN_SLOW_LIBS="$(SYN_SLOW_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
	  NUM_CORES=$(NUM_CORES) SYN_THREADS=$(NUM_CORES); \
	for run in $(PNR_RUNS); do \
	  $(PNR_RUN) $(ROOT) build/pnr $(PNR_RUN_FILE) $$run; \
	done; \
	$(PYTHON) syn/layout/report.py build/pnr $(PNR_RUN_FILE) $(PNR_RUNS)

# python packages for the test generators, pinned in scripts/requirements.txt
venv: build/venv/.done

build/venv/.done: scripts/requirements.txt
	python3 -m venv build/venv
	build/venv/bin/pip install --quiet -r scripts/requirements.txt
	touch $@

clean:
	rm -rf build/test build/lint build/elab build/mutants build/syn build/pnr build/coverage

FORCE:
