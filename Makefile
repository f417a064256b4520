# Floro-SF build and test targets. Commands of the team's own tools live in
# tools/flo.mk, so this file names only open tools.

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
INCDIR := rtl/include

include tools/flo.mk
include tools/flow.mk

TOP_LIST := rtl/flo_top.f
UNIT_LISTS := $(sort $(wildcard rtl/*/files.f))
VERILATOR_LINT := verilator --lint-only -Wall +incdir+$(INCDIR)

.PHONY: all ci lint lint-top lint-units test test-long elab coverage formal formal-induct formal-deep model mutants mutants-draw clean

all: ci

# ci: every target at once, sharing JOBS job slots (scripts/slots.py), so the
# machine never runs more jobs than JOBS and every wall-clock limit of a
# proof, test line or mutant row counts from the moment its job has a core.
# The tests begin with their full-size lines, one at a time, and the other
# targets need little memory, so they may run beside them.
CI_PARTS := test formal lint elab coverage mutants
SLOT := $(PYTHON) scripts/slots.py

ci:
	@rm -rf $(BUILD)/ci; mkdir -p $(BUILD)/ci/slots
	@for slot in $$(seq $(JOBS)); do touch $(BUILD)/ci/slots/slot.$$slot; done
	@FLO_SLOTS=$(abspath $(BUILD)/ci/slots) $(MAKE) --no-print-directory -k -O -j $(words $(CI_PARTS)) \
	    $(CI_PARTS:%=ci-%) || true
	@echo "ci results:"; status=0; \
	for part in $(CI_PARTS); do \
	    cat $(BUILD)/ci/$$part.result 2>/dev/null || echo "$$part: did not run"; \
	    grep -q ': pass' $(BUILD)/ci/$$part.result 2>/dev/null && continue; \
	    status=1; grep -a -E '^(FAIL|fail)|did not pass|[Ee]rror' $(BUILD)/ci/$$part.log 2>/dev/null | head -n 20; \
	done; exit $$status

# a part always succeeds and leaves its result and log, so that one failure
# does not stop the others, and the summary can repeat what failed
ci-%:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; then result=pass; else result=FAIL; fi; \
	cat $(BUILD)/ci/$*.log; \
	echo "$*: $$result in $$(( $$(date +%s) - start )) s" | tee $(BUILD)/ci/$*.result

# lint: both shipped builds in slang, the reduced one in Verilator, and every
# unit alone at full size in Verilator, whose lint of the full-size top level
# does not fit (a listed known issue)
LINT_UNITS := $(filter-out common,$(patsubst rtl/%/files.f,%,$(UNIT_LISTS)))

lint: lint-top lint-units

LINT_PARALLEL ?= $(JOBS)

# stats and im_disp take longest, so they start first
lint-units:
	@printf '%s\n' $(filter stats im_disp,$(LINT_UNITS)) $(filter-out stats im_disp,$(LINT_UNITS)) | xargs -P $(LINT_PARALLEL) -I{} sh -c \
	    'echo "verilator lint flo_{} at default size"; \
	     $(SLOT) $(VERILATOR_LINT) -f rtl/common/files.f -f rtl/{}/files.f --top-module flo_{}'

lint-top:
	$(SLOT) $(VERILATOR_LINT) -f $(TOP_LIST) --top-module flo_top -GMOD_PORTS=4 -GCENTERS=4 -GMODULES=4 -GCLASSES=2
	$(SLOT) slang --quiet -I$(INCDIR) -f $(TOP_LIST) --top flo_top
	$(SLOT) slang --quiet -I$(INCDIR) -f $(TOP_LIST) --top flo_top -GMOD_PORTS=4 -GCENTERS=4 -GMODULES=4 -GCLASSES=2

# test: unit and top-level lists, ci selection; TEST_LISTS and TEST_SELECT
# run other lists, for example a list of one line
TEST_LISTS ?= dv/unit/tests.txt dv/tests/tests.txt
TEST_SELECT ?= ci

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --select $(TEST_SELECT) \
	    --known dv/tests/known_issues.txt --times dv/tests/times.txt $(TEST_LISTS)

test-long:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test-long --jobs $(JOBS) --select long \
	    --known dv/tests/known_issues.txt dv/tests/tests.txt

# elab: whole design through synthesis's reader, no latch, loop or bad net
elab:
	$(SLOT) $(MAKE) --no-print-directory elab-top

# coverage: line and branch coverage of selected top-level tests in Verilator,
# merged over the sizes of dv/coverage/runs.txt, with a goal of 90% each
coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

# formal: proofs at C(2,2,2). Each job has its own time limit in its .sby
# file, and anything but a pass, an undecided proof or a time-out included,
# fails the target unless the job is a known issue of FORMAL_KNOWN
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_PARALLEL ?= $(JOBS)
FORMAL_KNOWN := dv/formal/known_issues.txt

# a job that did not pass: its log, and a failure unless listed. The list
# names each job by its path under dv/formal without .sby, because the
# bounded and the induction job of a store share a file name.
define formal_missed
if grep -q "^$$key " $(FORMAL_KNOWN); then \
    echo "$(1): $$key did not pass, as listed in $(FORMAL_KNOWN)"; \
else \
    echo "$(1): $$key did not pass"; exit 1; \
fi
endef

define formal_passed
if grep -q "^$$key " $(FORMAL_KNOWN); then \
    echo "$(1): $$key is listed in $(FORMAL_KNOWN) but passed"; \
fi
endef

formal:
	mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_JOBS) | xargs -P $(FORMAL_PARALLEL) -I{} sh -c ' \
	    name=$$(basename {} .sby); key=$$name; \
	    if $(SLOT) sby -f --prefix $(BUILD)/formal/$$name {} > $(BUILD)/formal/$$name.log 2>&1; then \
	        grep -h "DONE" $(BUILD)/formal/$$name.log; $(call formal_passed,formal); \
	    else \
	        tail -n 20 $(BUILD)/formal/$$name.log; $(call formal_missed,formal); \
	    fi'

# formal-induct: k-induction of the three cell stores, the dispatcher and the
# fence with the credit counts, and the cycles the dispatcher's bound must
# reach, outside ci for its run time (doc/formal.rst). Each job proves its
# groups of invariants one after the other
formal-induct:
	mkdir -p $(BUILD)/formal-induct
	@status=0; for job in $(sort $(wildcard dv/formal/induct/*.sby)); do \
	    name=$$(basename $$job .sby); key=induct/$$name; \
	    if sby --sequential -f --prefix $(BUILD)/formal-induct/$$name $$job \
	        > $(BUILD)/formal-induct/$$name.log 2>&1; then \
	        grep -h "DONE" $(BUILD)/formal-induct/$$name.log; $(call formal_passed,formal-induct); \
	    else \
	        grep -h "DONE\|summary: .*returned" $(BUILD)/formal-induct/$$name.log; \
	        ( $(call formal_missed,formal-induct) ) || status=1; \
	    fi; \
	done; exit $$status

# formal-deep: bounded checks that need more cycles than a solver reaches in
# ci time, for now order from source to destination on the whole fabric,
# outside ci
formal-deep:
	mkdir -p $(BUILD)/formal-deep
	@status=0; for job in $(sort $(wildcard dv/formal/deep/*.sby)); do \
	    name=$$(basename $$job .sby); key=deep/$$name; \
	    if sby -f --prefix $(BUILD)/formal-deep/$$name $$job \
	        > $(BUILD)/formal-deep/$$name.log 2>&1; then \
	        grep -h "DONE" $(BUILD)/formal-deep/$$name.log; $(call formal_passed,formal-deep); \
	    else \
	        grep -h "DONE\|summary: .*returned\|summary: .*failed\|Checking assertions in step" \
	            $(BUILD)/formal-deep/$$name.log | tail -n 3; \
	        ( $(call formal_missed,formal-deep) ) || status=1; \
	    fi; \
	done; exit $$status

# model: protocol models, outside ci
model:
	$(PYTHON) scripts/run_models.py --build $(BUILD)/model --known dv/murphi/known_issues.txt dv/murphi/*.m

# mutants: deliberate test bugs on copies of the rtl
mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_ARGS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

clean:
	rm -rf $(BUILD)
