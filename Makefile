ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

include $(ROOT)/tools/tools.mk

PYTHON ?= $(if $(wildcard $(ROOT)/build/venv/bin/python),$(ROOT)/build/venv/bin/python,python3)
export PYTHON

# every dv/unit/<name>/ and dv/top/<name>/ with tb_<name>.sv and files.f is a test
TEST_DIRS := $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f dv/top/*/files.f))
TEST_DIRS := $(foreach d,$(TEST_DIRS),$(if $(wildcard $(d)/tb_$(notdir $(d)).sv),$(d)))
TESTS := $(notdir $(TEST_DIRS))
test_dir = $(filter %/$(1),$(TEST_DIRS))

MUTANT_TABLE := dv/mutants.tsv

.PHONY: all ci lint test elab mutants venv clean list-tests $(addprefix test-,$(TESTS))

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
	$(PYTHON) scripts/test_summary.py --closing-only $(TESTS); \
	[ $$lint$$test$$elab = passedpassedpassed ] && case "$$mutants" in FAILED) exit 1;; esac

lint:
	@$(PYTHON) scripts/rtl_check.py lint

elab:
	@ELAB="$(ELAB)" $(PYTHON) scripts/rtl_check.py elab

# results are rebuilt on every call, so a test always runs against the current tree
build/test/%/result: FORCE
	@$(PYTHON) scripts/run_test.py $(call test_dir,$*)

test: $(addprefix build/test/,$(addsuffix /result,$(TESTS)))
	@$(PYTHON) scripts/test_summary.py $(TESTS)

$(addprefix test-,$(TESTS)): test-%: build/test/%/result
	@$(PYTHON) scripts/test_summary.py $*

list-tests:
	@for t in $(TESTS); do echo $$t; done

mutants:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE)

# python packages for the test generators, pinned in scripts/requirements.txt
venv: build/venv/.done

build/venv/.done: scripts/requirements.txt
	python3 -m venv build/venv
	build/venv/bin/pip install --quiet -r scripts/requirements.txt
	touch $@

clean:
	rm -rf build/test build/lint build/elab build/mutants

FORCE:
