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

.PHONY: all ci lint lint-top test test-long elab model mutants mutants-draw clean

all: ci

ci: lint test elab mutants

# lint: both shipped builds in slang, the reduced one in Verilator, which
# runs out of memory on the full-size build (a listed known issue)
lint: lint-top

lint-top:
	$(VERILATOR_LINT) -f $(TOP_LIST) --top-module flo_top -GMOD_PORTS=4 -GCENTERS=4 -GMODULES=4 -GCLASSES=2
	slang --quiet -I$(INCDIR) -f $(TOP_LIST) --top flo_top
	slang --quiet -I$(INCDIR) -f $(TOP_LIST) --top flo_top -GMOD_PORTS=4 -GCENTERS=4 -GMODULES=4 -GCLASSES=2

# test: unit and top-level lists, ci selection
test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --select ci \
	    --known dv/tests/known_issues.txt dv/unit/tests.txt dv/tests/tests.txt

test-long:
	$(PYTHON) scripts/run_tests.py --build $(BUILD)/test-long --jobs $(JOBS) --select long \
	    --known dv/tests/known_issues.txt dv/tests/tests.txt

# elab: whole design through synthesis's reader, no latch, loop or bad net
elab: elab-top

# model: protocol models, outside ci
model:
	$(PYTHON) scripts/run_models.py --build $(BUILD)/model dv/murphi/*.m

# mutants: deliberate test bugs on copies of the rtl
mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_ARGS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

clean:
	rm -rf $(BUILD)
