# Synthesis (gatesyn), layout (laypnr under the OpenROAD flow scripts) and
# equivalence (eqcheck). The top Makefile includes this after tools/flo.mk.

include syn/asap7.mk

SYN_TOP ?=
SYN_PARAMS ?=
unit_lists = $(if $(wildcard rtl/$(1:flo_%=%)/files.f),rtl/common/files.f rtl/$(1:flo_%=%)/files.f,$(TOP_LIST))
SYN_LISTS ?= $(call unit_lists,$(SYN_TOP))
SPACE := $(subst ,, )
COMMA := ,
SYN_NAME = $(SYN_TOP)$(subst =,,$(subst $(SPACE),,$(foreach param,$(SYN_PARAMS),.$(param))))
SYN_DIR = $(BUILD)/synth/$(SYN_NAME)
SYN_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-one
SYN_THREADS ?= $(if $(filter-out 1 2 3,$(JOBS)),4,$(JOBS))
SYN_BLACKBOX ?=
SYN_MODEL_LIBS ?=
SYN_UNITS ?= flo_ingress flo_im_buf flo_im_disp flo_cm flo_om flo_egress flo_credit flo_fence flo_stats flo_regs

.PHONY: synth synth-one synth-full synth-models synth-units

# one unit with SYN_TOP, else the whole design, unit by unit
synth: $(if $(SYN_TOP),synth-one,synth-full)

# fails unless the FLOW-040 result line is found and read, or when its slack is negative
synth-one:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR); rm -f $(SYN_DIR)/summary.txt
	@echo "synth $(SYN_NAME): gatesyn, log in $(SYN_DIR)/synth.log"
	@SYN_TOP="$(SYN_TOP)" SYN_PARAMS="$(SYN_PARAMS)" SYN_LISTS="$(SYN_LISTS)" \
	    SYN_LIBS="$(FLO_SLOW_LIBS) $(FLO_MACRO_LIBS) $(SYN_MODEL_LIBS)" SYN_MACROS="$(FLO_MACROS)" \
	    SYN_DONT_USE="$(FLO_DONT_USE)" SYN_SDC=syn/flo.sdc SYN_OUT=$(SYN_DIR) SYN_THREADS=$(SYN_THREADS) \
	    SYN_BLACKBOX="$(SYN_BLACKBOX)" \
	    gatesyn tools/synth.tcl > $(SYN_DIR)/synth.log 2>&1 \
	    || { tail -n 20 $(SYN_DIR)/synth.log; echo "synth $(SYN_NAME): gatesyn failed"; exit 1; }
	@log=$(SYN_DIR)/synth.log; \
	result=$$(sed -nE 's/.*\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); the clock of ([0-9]+) ps is (met with|missed by) ([0-9]+) ps.*/\1 \2 \3 \4 \5 \6/p' $$log | tail -n 1); \
	if [ -z "$$result" ]; then echo "synth $(SYN_NAME): no FLOW-040 result line in $$log"; exit 1; fi; \
	set -- $$result; cells=$$1; registers=$$2; area=$$3; period=$$4; \
	if [ "$$5" = "met" ]; then slack=$$7; else slack=-$$7; fi; \
	macros=$$(awk -v names="$(FLO_MACROS)" 'BEGIN { split(names, list, " "); for (i in list) macro[list[i]] = 1 } \
	    NF == 3 && ($$3 in macro) { total += $$1 } END { print total + 0 }' $$log); \
	path=$$(sed -nE 's/.*\[FLOW-046\] the latest path runs from ([^ ]+) to ([^ ,;]+).*/\1 -> \2/p' $$log | tail -n 1); \
	printf '%s slack %s ps, %s cells, %s registers, %s macros, area %s um2, period %s ps, worst path %s\n' \
	    "$(SYN_NAME)" "$$slack" "$$cells" "$$registers" "$$macros" "$$area" "$$period" "$$path" \
	    | tee $(SYN_DIR)/summary.txt; \
	test "$$slack" -ge 0 || { echo "synth $(SYN_NAME): setup slack is negative"; exit 1; }

# The whole design is timed one level at a time. The units repeated in the top
# level are synthesized once each at default size, and OpenROAD's timer writes
# a timing model of each from its netlist (syn/unit_model.tcl) for the
# top-level run, where they are black boxes. SYN_FULL_PARAMS runs the same flow at a smaller
# size, in folders named after it.
SYN_MODELS ?= flo_ingress flo_im_buf flo_im_disp flo_cm flo_om flo_egress
SYN_FULL_PARAMS ?=
FULL_SUFFIX = $(subst =,,$(subst $(SPACE),,$(foreach param,$(SYN_FULL_PARAMS),.$(param))))
FULL_DIR = $(BUILD)/synth
MODEL_DIR = $(FULL_DIR)/models$(FULL_SUFFIX)
MODEL_LIBS = $(SYN_MODELS:%=$(MODEL_DIR)/%.lib)
TOP_NAME = flo_top.boxes$(FULL_SUFFIX)
TOP_DIR = $(FULL_DIR)/$(TOP_NAME)

.SECONDEXPANSION:
$(MODEL_LIBS): $(MODEL_DIR)/%.lib: $$(wildcard rtl/$$(subst flo_,,$$*)/*.v) \
    $(wildcard rtl/common/*.v rtl/include/*.vh) syn/flo.sdc syn/unit_model.tcl tools/synth.tcl
	@mkdir -p $(MODEL_DIR)
	@unit=$(FULL_DIR)/$*$(FULL_SUFFIX); \
	$(SYN_MAKE) SYN_TOP=$* SYN_PARAMS="$(SYN_FULL_PARAMS)" || test -s $$unit/summary.txt
	@unit=$(FULL_DIR)/$*$(FULL_SUFFIX); \
	MODEL_TOP=$* MODEL_NETLIST=$$unit/$*.v MODEL_SDC=syn/flo.sdc MODEL_OUT=$@ \
	    MODEL_LEFS="$(FLO_TECH_LEFS) $(FLO_MACRO_LEFS)" MODEL_LIBS="$(FLO_SLOW_LIBS) $(FLO_MACRO_LIBS)" \
	    MODEL_DONT_USE="$(FLO_DONT_USE)" \
	    openroad -no_init -no_splash -exit syn/unit_model.tcl > $$unit/model.log 2>&1 \
	    || { tail -n 20 $$unit/model.log; echo "synth: timing model of $* failed"; exit 1; }
	@test -s $@ || { echo "synth: no timing model $@"; exit 1; }

synth-models: $(MODEL_LIBS)

# every slack of the units and of the top level must be met; totals count
# each unit once for every instance in the top-level netlist, where the
# black boxes already stand as one cell each with the area of their model,
# which counts the buffers of the model's repair
synth-full: $(MODEL_LIBS)
	@$(SYN_MAKE) SYN_TOP=flo_top SYN_NAME=$(TOP_NAME) SYN_PARAMS="$(SYN_FULL_PARAMS)" SYN_BLACKBOX="$(SYN_MODELS)" SYN_MODEL_LIBS="$(MODEL_LIBS)" \
	    || test -s $(TOP_DIR)/summary.txt
	@out=$(FULL_DIR)/full$(FULL_SUFFIX).txt; rm -f $$out; status=0; \
	for unit in $(SYN_MODELS); do \
	    count=$$(grep -cE "^ *$$unit +[a-zA-Z_\\]" $(TOP_DIR)/flo_top.v); \
	    test $$count -gt 0 || { echo "synth: no instance of $$unit in $(TOP_DIR)/flo_top.v"; status=1; }; \
	    model_area=$$(sed -nE 's/^ *area : ([0-9.]+).*/\1/p' $(MODEL_DIR)/$$unit.lib | head -n 1); \
	    test -n "$$model_area" || { echo "synth: no area in $(MODEL_DIR)/$$unit.lib"; status=1; }; \
	    echo "$$count x $$(cat $(FULL_DIR)/$$unit$(FULL_SUFFIX)/summary.txt), model area $$model_area" >> $$out; \
	done; \
	echo "1 x $$(cat $(TOP_DIR)/summary.txt) (units as models)" >> $$out; \
	awk '{ n = $$1; slack = $$5; cells += n * $$7; regs += n * $$9; macros += n * $$11; area += n * $$14; \
	       if ($$3 ~ /^flo_top/) { cells -= boxes; area -= box_area } else { boxes += n; box_area += n * $$NF } \
	       if (slack < worst || NR == 1) worst = slack } \
	     END { printf "whole design: worst slack %d ps, %d cells, %d registers, %d macros, area %.0f um2\n", \
	           worst, cells, regs, macros, area; exit worst < 0 }' $$out >> $$out || status=1; \
	cat $$out; exit $$status

# every unit whose rtl exists, at default size; the summary table goes to synth/summary.txt
synth-units:
	@rm -f $(BUILD)/synth/summary.txt; mkdir -p $(BUILD)/synth; status=0; \
	for top in $(SYN_UNITS); do \
	    unit=$${top#flo_}; \
	    if [ ! -f rtl/$$unit/files.f ]; then echo "$$top: no rtl yet" | tee -a $(BUILD)/synth/summary.txt; continue; fi; \
	    $(SYN_MAKE) SYN_TOP=$$top SYN_PARAMS= || status=1; \
	    cat $(BUILD)/synth/$$top/summary.txt >> $(BUILD)/synth/summary.txt 2>/dev/null \
	        || { echo "$$top: no result" >> $(BUILD)/synth/summary.txt; status=1; }; \
	done; \
	if [ -f rtl/im_disp/files.f ]; then \
	    $(SYN_MAKE) SYN_TOP=flo_im_disp SYN_PARAMS=CENTERS=16 || status=1; \
	    cat $(BUILD)/synth/flo_im_disp.CENTERS16/summary.txt >> $(BUILD)/synth/summary.txt 2>/dev/null \
	        || { echo "flo_im_disp.CENTERS16: no result" >> $(BUILD)/synth/summary.txt; status=1; }; \
	fi; \
	cat $(BUILD)/synth/summary.txt; exit $$status

# layout: gatesyn's netlist through the OpenROAD flow scripts with laypnr
PNR_TOP ?=
PNR_SIZE = MOD_PORTS=4 CENTERS=4 MODULES=4 CLASSES=2
PNR_UNITS ?= flo_ingress flo_im_buf flo_im_disp flo_cm flo_om flo_egress flo_credit flo_fence flo_stats flo_regs
pnr_params = $(if $(filter flo_credit,$(1)),SOURCES=4 ENTRIES=4 DESTS=4,$(PNR_SIZE))
PNR_PARAMS ?= $(call pnr_params,$(PNR_TOP))
PNR_NAME = $(PNR_TOP)$(subst =,,$(subst $(SPACE),,$(foreach param,$(PNR_PARAMS),.$(param))))
PNR_DIR = $(abspath $(BUILD))/pnr/$(PNR_NAME)
PNR_NETLIST = $(abspath $(BUILD))/synth/$(PNR_NAME)/$(PNR_TOP).v
PNR_CORES ?= $(if $(filter-out 1 2 3,$(JOBS)),4,$(JOBS))
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/config.mk) FLO_ROOT=$(CURDIR) FLO_TOP=$(PNR_TOP) \
    FLO_NETLIST=$(PNR_NETLIST) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
    OPENROAD_EXE=$$(command -v laypnr)

.PHONY: pnr pnr-one pnr-all
pnr: $(if $(PNR_TOP),pnr-one,pnr-all)

# every unit in turn; the first line of each summary goes to pnr/summary.txt
pnr-all:
	@mkdir -p $(BUILD)/pnr; rm -f $(BUILD)/pnr/summary.txt; status=0; \
	for top in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-one PNR_TOP=$$top \
	        && echo "$$top: PASS" >> $(BUILD)/pnr/summary.txt \
	        || { echo "$$top: FAIL" >> $(BUILD)/pnr/summary.txt; status=1; }; \
	done; \
	cat $(BUILD)/pnr/summary.txt; exit $$status

pnr-one:
	@$(SYN_MAKE) SYN_TOP=$(PNR_TOP) SYN_PARAMS="$(PNR_PARAMS)"
	@mkdir -p $(PNR_DIR)
	@echo "pnr $(PNR_NAME): laypnr, log in $(PNR_DIR)/flow.log"
	@$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr $(PNR_NAME): flow failed"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-check PNR_TOP=$(PNR_TOP) PNR_PARAMS="$(PNR_PARAMS)"

# figures of a finished layout, read back by tools/check_layout.py; a missing
# report, section or figure fails
.PHONY: pnr-check
pnr-check:
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/check_layout.tcl) RUN_LOG_NAME_STEM=check > $(PNR_DIR)/check.out 2>&1 \
	    || { tail -n 20 $(PNR_DIR)/check.out; echo "pnr $(PNR_NAME): layout check script failed"; exit 1; }
	@$(PYTHON) tools/check_layout.py $(PNR_DIR) $(PNR_TOP) > $(PNR_DIR)/summary.txt; status=$$?; \
	    cat $(PNR_DIR)/summary.txt; exit $$status

# equivalence of the routed netlist (EQ_NETLIST=synth: the synthesized one) to the rtl
EQ_NETLIST ?= routed
EQ_DIR = $(abspath $(BUILD))/eq/$(PNR_NAME).$(EQ_NETLIST)
EQ_LIBS = $(FLO_SLOW_LIBS) $(FLO_MACRO_LIBS)
EQ_SOURCE = $(if $(filter synth,$(EQ_NETLIST)),$(PNR_NETLIST),$(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v)
EQ_THREADS ?= $(PNR_CORES)
EQ_WALL ?= 1800

# Units whose routed netlist gets no answer against the rtl in one job are
# proved in two: the rtl against the synthesized netlist, guided by the stages
# of its synthesis, then that netlist against the routed one, register by
# register.
EQ_STEP_UNITS ?= flo_im_disp flo_im_buf
eq_target = $(if $(filter $(1),$(EQ_STEP_UNITS)),equiv-steps,equiv-one)

.PHONY: equiv equiv-one equiv-all equiv-steps
equiv: $(if $(PNR_TOP),$(call eq_target,$(PNR_TOP)),equiv-all)

equiv-steps:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-one PNR_TOP=$(PNR_TOP) EQ_NETLIST=synth
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) equiv-layout PNR_TOP=$(PNR_TOP)

equiv-all:
	@mkdir -p $(BUILD)/eq; rm -f $(BUILD)/eq/summary.txt; status=0; \
	for top in $(PNR_UNITS); do \
	    target=$$(case " $(EQ_STEP_UNITS) " in *" $$top "*) echo equiv-steps;; *) echo equiv-one;; esac); \
	    $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target PNR_TOP=$$top \
	        && echo "$$top: EQUIVALENT" >> $(BUILD)/eq/summary.txt \
	        || { echo "$$top: FAIL" >> $(BUILD)/eq/summary.txt; status=1; }; \
	done; \
	cat $(BUILD)/eq/summary.txt; exit $$status

equiv-one:
	@test -f $(EQ_SOURCE) || { echo "eqcheck: no netlist $(EQ_SOURCE), run make pnr first"; exit 1; }
	@rm -rf $(EQ_DIR); mkdir -p $(EQ_DIR)/in
	@gatesyn ref --top $(PNR_TOP) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(FLO_MACROS)) \
	    -I $(INCDIR) $(addprefix -G ,$(PNR_PARAMS)) $(addprefix -f ,$(call unit_lists,$(PNR_TOP))) \
	    -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/findings.txt > $(EQ_DIR)/ref.log 2>&1 \
	    || { tail -n 20 $(EQ_DIR)/ref.log; echo "eqcheck: reference failed"; exit 1; }
	@cp $(EQ_SOURCE) $(EQ_DIR)/in/net.v
	@cp -r $(dir $(PNR_NETLIST))stages $(EQ_DIR)/in/st
	@x_kinds=$$(grep -cE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/in/findings.txt); \
	golden_x=$$(test "$$x_kinds" -gt 0 && echo dont_care || echo free); \
	echo "eqcheck $(PNR_NAME): $$x_kinds findings of undefined values in the reference, golden_x $$golden_x"; \
	{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(PNR_TOP)'"; \
	   echo "verilog_design2_top: '$(PNR_TOP)'"; \
	   echo "liberty_files: [$(subst $(SPACE),$(COMMA) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: $$golden_x"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "reset: {rst: 1}"; \
	   echo "reset_cycles: 2"; \
	   echo "hints: ['in/st']"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	   echo "report_json: 'report.json'"; } > $(EQ_DIR)/job.yaml
	@echo "eqcheck $(PNR_NAME) $(EQ_NETLIST): log in $(EQ_DIR)/eq.log"
	@cd $(EQ_DIR) && eqcheck --config job.yaml > eq.log 2>&1; status=$$?; \
	    grep -o 'Verdict: .*' eq.log | cut -c1-200; exit $$status

# the routed netlist against the synthesized one, register by register; with
# equiv-one's check of the synthesized netlist this covers a unit whose
# routed netlist gets no answer against the rtl
.PHONY: equiv-layout
EQ_LAYOUT_DIR = $(abspath $(BUILD))/eq/$(PNR_NAME).layout

equiv-layout:
	@test -f $(PNR_NETLIST) -a -f $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v \
	    || { echo "eqcheck: no synthesized or routed netlist of $(PNR_NAME), run make pnr first"; exit 1; }
	@rm -rf $(EQ_LAYOUT_DIR); mkdir -p $(EQ_LAYOUT_DIR)/in
	@cp $(PNR_NETLIST) $(EQ_LAYOUT_DIR)/in/synth.v
	@cp $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v $(EQ_LAYOUT_DIR)/in/net.v
	@{ echo "input_paths: ['in/synth.v', 'in/net.v']"; \
	   echo "verilog_design1_top: '$(PNR_TOP)'"; \
	   echo "verilog_design2_top: '$(PNR_TOP)'"; \
	   echo "liberty_files: [$(subst $(SPACE),$(COMMA) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]"; \
	   echo "registers: paired"; \
	   echo "clock: ['clk']"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: 600"; \
	   echo "report_json: 'report.json'"; } > $(EQ_LAYOUT_DIR)/job.yaml
	@echo "eqcheck $(PNR_NAME) routed against synthesized: log in $(EQ_LAYOUT_DIR)/eq.log"
	@cd $(EQ_LAYOUT_DIR) && eqcheck --config job.yaml > eq.log 2>&1; status=$$?; \
	    grep -o 'Verdict: .*' eq.log | cut -c1-200; exit $$status

# one top-level test on the synthesized netlist in the simulator, from X, with
# the kit's cell models and the macro models; the top checker binds by the
# parameters that the netlist lost, so they are written back into its header
GATE_PARAMS ?= MOD_PORTS=2 CENTERS=2 MODULES=2 CLASSES=2
GATE_TEST ?= multicast
GATE_SEED ?= 71
GATE_CYCLES ?= 1000
GATE_ARGS ?= +stats
GATE_NAME = flo_top$(subst =,,$(subst $(SPACE),,$(foreach param,$(GATE_PARAMS),.$(param))))
GATE_DIR = $(BUILD)/gate/$(GATE_NAME)
GATE_CELLS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_HEADER = $(GATE_PARAMS) GROUPS=1024 UPSTREAM_LAG=2

.PHONY: gate-test
$(BUILD)/synth/$(GATE_NAME)/flo_top.v: $(wildcard rtl/*/*.v rtl/include/*.vh) syn/flo.sdc tools/synth.tcl
	@$(SYN_MAKE) SYN_TOP=flo_top SYN_PARAMS="$(GATE_PARAMS)"

gate-test: $(BUILD)/synth/$(GATE_NAME)/flo_top.v
	@rm -rf $(GATE_DIR); mkdir -p $(GATE_DIR)
	@header='$(subst |, ,$(subst $(SPACE),$(COMMA)|,$(foreach param,$(GATE_HEADER),parameter|$(param))))'; \
	    sed -E "0,/^module flo_top *\(/s//module flo_top #($$header) (/" $(BUILD)/synth/$(GATE_NAME)/flo_top.v > $(GATE_DIR)/flo_top.v
	@grep -q '^module flo_top #(' $(GATE_DIR)/flo_top.v || { echo "gate-test: no flo_top header in the netlist"; exit 1; }
	@{ echo "+incdir+$(CURDIR)/$(INCDIR)"; echo "+incdir+$(CURDIR)/dv/tb"; echo "+define+FLO_NETLIST"; \
	   echo "$(abspath $(GATE_DIR))/flo_top.v"; \
	   for model in $(GATE_CELLS) $(addprefix $(CURDIR)/rtl/common/,$(addsuffix .v,$(FLO_MACROS))) \
	       $(addprefix $(CURDIR)/,dv/tb/flo_tb_pkg.sv dv/bind/flo_top_chk.sv dv/tb/flo_tb.sv); do echo $$model; done; } \
	    > $(GATE_DIR)/gate.f
	@echo "gate-test $(GATE_NAME) $(GATE_TEST): poppy, log in $(GATE_DIR)/sim.log"
	@cd $(GATE_DIR) && poppy sim -nospecify -f gate.f --top flo_tb --seed $(GATE_SEED) \
	    $(addprefix -G,$(GATE_PARAMS)) $(sort $(wildcard $(CURDIR)/dv/model/*.c)) \
	    +test=$(GATE_TEST) +seed=$(GATE_SEED) +cycles=$(GATE_CYCLES) $(GATE_ARGS) > sim.log 2>&1; status=$$?; \
	    tail -n 5 sim.log; \
	    test $$status -eq 0 && ! grep -q '^FAIL' sim.log && grep -q '^PASS $(GATE_TEST)' sim.log
