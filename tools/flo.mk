# Commands of the team's simulator (poppy), synthesis (gatesyn), router
# (laypnr) and equivalence checker (eqcheck). The top Makefile includes this.

# simulator, used by scripts/run_tests.py and scripts/mutants.py
# one simulation thread each, because the runners already keep every core busy
# with parallel jobs, and more threads per job only oversubscribe the machine.
# At C(4,4,4) --threads 2 gave no gain either, nor did --no-cover, --check off
# or --cache (dv/tests/README.rst, Cost of a full-size run)
export FLO_SIM := poppy sim --threads 1 +incdir+$(INCDIR)
export FLO_SIM_SEED := --seed
export FLO_SIM_PARAM := -G
export FLO_SIM_RANDOM := --two-state=random:SEED --two-state-module flo_top
# start of the simulator's report of an $error, $fatal or failed assertion
export FLO_SIM_ERROR := ^(ERROR|FATAL):

# lines above 16 ports: most of the peak of a run is code that the simulator
# compiles while it runs, and two compiling threads lowered the peak of a
# 14,500-cycle uniform at C(4,4,4) from 2.7 to 1.9 GB without slowing it
export FLO_SIM_LARGE := --build-threads 2

# mutant runs: a status file that gives the simulated end time, a limit in
# simulated time that serves as the cycle watchdog, and the elaboration check
export FLO_SIM_STATUS := --status-ended --status
export FLO_SIM_LIMIT := -timeout
export FLO_SIM_END := finish
export FLO_ELAB = gatesyn lint --top flo_top --rules chip --no-latches -I $(INCDIR) -f $(TOP_LIST)
export FLO_ELAB_PARAM := -G

.PHONY: elab-top
elab-top:
	mkdir -p $(BUILD)/elab
	gatesyn lint --top flo_top --rules chip --no-latches -I $(INCDIR) -f $(TOP_LIST) \
	    --lists $(BUILD)/elab/flo_top_
	gatesyn lint --top flo_top --rules chip --no-latches -I $(INCDIR) -f $(TOP_LIST) \
	    -G MOD_PORTS=4 -G CENTERS=4 -G MODULES=4 -G CLASSES=2

# every tool a ci target calls must be on the path; a missing one fails
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn verilator verilator_coverage slang sby yosys yices-smt2 eqy; do \
	    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
