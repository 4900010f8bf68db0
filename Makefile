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
CI_STEPS := lint elab test coverage formal mutants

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
SYN_SMALL_LIST := rtl/csh_gnss_small.f
SYN_UNITS := csh_corr_lane csh_code_gen csh_loop_engine csh_lock_cn0 csh_dump_mgr csh_ring_dma csh_acq_search \
  csh_acq csh_mitigation csh_host_if csh_band_if csh_timebase csh_chan_mgr csh_update_arb
# csh_gnss is the large build, and csh_gnss_small the same top with LargeBuild = 0
SYN_TOPS := csh_gnss csh_gnss_small $(SYN_UNITS)
syn_module = $(if $(filter csh_gnss_small,$(1)),csh_gnss,$(1))
syn_list = $(if $(filter csh_gnss_small,$(1)),$(SYN_SMALL_LIST),$(SYN_LIST))
syn_params = $(if $(filter csh_gnss_small,$(1)),LargeBuild=0)

.PHONY: all ci ci-runs $(addprefix ci-,$(CI_STEPS)) lint test test-times test-verilator elab synth netlist pnr mutants coverage venv clean list-tests $(addprefix test-,$(TESTS))

all: ci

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

# results are rebuilt on every call, so a test always runs against the current tree; make ci
# sets REUSE_RESULTS for its steps, which judge the results that its single graph has just made
RESULT_PREREQ := $(if $(REUSE_RESULTS),,FORCE)

build/test/%/result: $(RESULT_PREREQ)
	@$(PYTHON) scripts/run_test.py $(call test_dir,$*) $(SIM)

# Verilator compiles the per-cycle code of these tests without optimization. Each runs for a few
# CPU seconds at -O1 and about ten times as long at -O0, which the shorter build more than repays
VERILATOR_O0_TESTS := dump_mgr host_if pps_event ring_dma
verilator_opt = $(if $(filter $(1),$(VERILATOR_O0_TESTS)),-O0,-O1)

build/test/%/verilator/result: $(RESULT_PREREQ)
	@VERILATOR_OPT_FAST=$(call verilator_opt,$*) $(PYTHON) scripts/run_test.py $(call test_dir,$*) verilator

# make starts the runs in the order of this list, so the runs of most CPU seconds in
# dv/test_times.txt go first and the cores finish together; a run the list lacks goes first of all
TEST_TIMES := dv/test_times.txt
run_target = $(if $(filter formal/%,$(1)),$(FORMAL_OUT)/$(1:formal/%=%)/result,$(if $(filter mutant/%,$(1)),\
  build/mutants/$(1:mutant/%=%)/outcome,build/test/$(1)/result))
TIMED_RESULTS := $(foreach r,$(shell awk '!/^\#/ && NF == 2 {print $$2, $$1}' $(TEST_TIMES) | sort -g -r | cut -d' ' -f2),\
  $(call run_target,$(r)))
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

# one target per row of the table, after the unchanged design's run of the row's test
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ {print $$1 ":" $$8}' $(MUTANT_TABLE))
MUTANT_OUTCOMES := $(foreach r,$(MUTANT_ROWS),build/mutants/$(firstword $(subst :, ,$(r)))/outcome)
$(foreach r,$(MUTANT_ROWS),$(eval build/mutants/$(firstword $(subst :, ,$(r)))/outcome: \
  $(call result_files,$(word 2,$(subst :, ,$(r))),$(SIM))))

build/mutants/%/outcome: $(RESULT_PREREQ)
	@$(PYTHON) scripts/mutants.py one --table $(MUTANT_TABLE) $*

mutants: $(call longest_first,$(MUTANT_OUTCOMES))
	@$(PYTHON) scripts/mutants.py summary --table $(MUTANT_TABLE)

# line and branch coverage from every unit test and these top-level tests under Verilator, and the
# cover points from those runs and the simulator log of every test; summary in build/coverage
COVERAGE_TOP_TESTS := pps_event
COVERAGE_TESTS := $(UNIT_TESTS) $(COVERAGE_TOP_TESTS)

coverage: $(call longest_first,$(call result_files,$(TESTS),$(SIM)) $(call result_files,$(COVERAGE_TESTS),verilator))
	@$(PYTHON) scripts/coverage.py --logs "$(TESTS)" $(COVERAGE_TESTS)

# every top-level test under Verilator from a random start state, two at a time with make -j2
test-verilator: $(call longest_first,$(call result_files,$(TOP_TESTS),verilator))
	@$(PYTHON) scripts/test_summary.py --simulators verilator --results $(call result_files,$(TOP_TESTS),verilator)

# every top is built even after a failure; the summary fails on any failed run or missed clock
synth:
	@export SYN_SLOW_LIBS="$(SYN_SLOW_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_DONT_USE="$(SYN_DONT_USE)"; \
	$(foreach top,$(SYN_TOPS),$(SYNTH_RUN) $(ROOT) build/syn/$(top) $(call syn_module,$(top)) $(SYN_SDC) \
	  $(call syn_list,$(top)) $(call syn_params,$(top));) \
	$(PYTHON) $(SYNTH_SUMMARY) build/syn $(SYN_TOPS)

# gate-level checks of the small build's netlist (not in CI): a start from unknown values through
# the reset in the simulator, then the main path's sequence shortened in Verilator from a random
# start, because the simulator runs that sequence on the netlist at fewer than 30 cycles a second;
# make synth writes the netlist, or this target synthesizes it when it is missing
NETLIST := build/syn/csh_gnss_small/synth.v
NETLIST_CELLS := $(sort $(wildcard $(SYN_PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
NETLIST_SEED := 1
NETLIST_JOBS := 3
# wall-clock seconds for both runs together, the second getting what the first left
NETLIST_LIMIT := 7200

netlist: $(NETLIST)
	@export NETLIST_CELLS="$(NETLIST_CELLS)" NETLIST_LIBS="$(SYN_SLOW_LIBS)"; status=0; \
	start=$$(date +%s); \
	$(NETLIST_RUN) $(ROOT) build/netlist/reset_known dv/netlist/reset_known $(NETLIST) x $(NETLIST_LIMIT) || status=1; \
	left=$$(( $(NETLIST_LIMIT) - $$(date +%s) + start )); [ $$left -gt 0 ] || left=1; \
	$(PYTHON) scripts/run_netlist.py dv/netlist/main_short $(NETLIST) build/netlist/main_short \
	  --seed $(NETLIST_SEED) --jobs $(NETLIST_JOBS) --limit $$left || status=1; \
	echo "netlist: $$(( $$(date +%s) - start )) s"; \
	exit $$status

$(NETLIST):
	@$(MAKE) --no-print-directory synth SYN_TOPS=csh_gnss_small || [ -f $@ ]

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
	rm -rf build/test build/lint build/elab build/mutants build/syn build/netlist build/pnr build/coverage build/ci build/gen_cache build/formal

# Every run of every step (the lint and elab steps, each test, each coverage run, proof task and
# mutant) is one target of a single make graph, started longest first, so the cores stay busy to the
# end. The steps then judge the results made once, and each runs even after another failed.

ci:
	@rm -f build/ci/*.status
	@$(MAKE) --no-print-directory -k ci-runs || echo "ci: a run could not be made"
	@failed=; \
	for step in $(CI_STEPS); do \
	  $(MAKE) --no-print-directory REUSE_RESULTS=1 ci-$$step || failed="$$failed $$step"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: failed steps:$$failed"; else echo "ci: every step passed ($(CI_STEPS))"; fi; \
	$(PYTHON) scripts/test_summary.py --closing-only --simulators "$(SIM)" --results $(TEST_RESULTS); \
	[ -z "$$failed" ]

ci-runs: $(call longest_first,build/ci/lint.status build/ci/elab.status $(TEST_RESULTS) \
  $(call result_files,$(COVERAGE_TOP_TESTS),verilator) $(FORMAL_RESULTS) $(MUTANT_OUTCOMES))

# lint and elab run as leaves of the graph, their output kept for the step that judges them
build/ci/%.status: $(RESULT_PREREQ)
	@mkdir -p build/ci
	@$(MAKE) --no-print-directory $* > build/ci/$*.log 2>&1; echo $$? > $@

$(addprefix ci-,lint elab): ci-%: build/ci/%.status
	@cat build/ci/$*.log
	@[ "$$(cat $<)" = 0 ]

$(addprefix ci-,test coverage formal mutants): ci-%:
	@$(MAKE) --no-print-directory $*

FORCE:
