# FLOW_HOME points to OpenROAD-flow-scripts, whose asap7 platform gives the
# libraries of both steps.
SYNTH   ?= gatesyn
ROUTER  ?= laypnr
EQCHECK ?= eqcheck

SYNTH_TOP     ?= bnt_node
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_LISTS   ?= $(NODE_F)
SYNTH_SDC     := syn/bnt_node.sdc
SYNTH_CLOCKS  ?= core_clk a_rx_clk b_rx_clk a_tx_clk b_tx_clk
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT  ?= high

# Units laid out one by one, each from its own file list rtl/UNIT.f. The whole node
# is far past the size that the flow takes in one run.
PNR_UNITS  ?= bnt_dup bnt_bqm
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := $(CURDIR)/syn/config.mk

# ---------------------------------------------------------------------------
# LIBRARIES
# ---------------------------------------------------------------------------
ASAP7_DIR     := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
# Every macro that the RAM wrapper may pick, so that any tiling links.
SYNTH_MACROS     := fakeram7_2048x39 fakeram_256x64 fakeram_256x128 fakeram7_256x32 fakeram_512x8
SYNTH_MACRO_LIBS := $(SYNTH_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYNTH_LEFS := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACROS:%=$(ASAP7_DIR)/lef/%.lef)
# The layout flow bars the same cells.
SYNTH_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_LATCH_CELLS := DHLx DLLx

.PHONY: synth pnr

comma := ,
space := $(subst ,, )

# ---------------------------------------------------------------------------
# SYNTHESIS
# ---------------------------------------------------------------------------
# $(call run-synth,top,file lists,folder,clocks[,stages folder])
define run-synth
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not hold the asap7 platform"; exit 1; }
	@rm -rf $(3) $(5); mkdir -p $(3)
	@echo "synthesis of $(1) into $(3)"
	@start=$$(date +%s); \
	SYNTH_TOP='$(1)' SYNTH_FILE_LISTS='$(2)' SYNTH_OUT='$(3)' SYNTH_CLOCKS='$(4)' SYNTH_STAGES='$(5)' \
	SYNTH_SDC='$(SYNTH_SDC)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_EFFORT='$(SYNTH_EFFORT)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	  $(SYNTH) tools/synth.tcl > $(3)/synth.log 2>&1 \
	  || { tail -40 $(3)/synth.log; echo "synthesis failed"; exit 1; }; \
	echo "run time $$(( $$(date +%s) - start )) s" | tee $(3)/runtime.txt
	@test -s $(3)/$(1).v || { echo "no netlist"; exit 1; }
	@if grep -n "SDC-002" $(3)/synth.log; then echo "constraints not applied"; exit 1; fi
	@for cell in $(SYNTH_LATCH_CELLS); do \
	  if grep -E -n "^ *$${cell}[0-9]" $(3)/$(1).v | head -5 | grep .; then \
	    echo "latch in the netlist"; exit 1; \
	  fi; \
	done
	@awk ' \
	  /^==== / { section = substr($$0, 6); next } \
	  section == "DESIGN AREA" && $$1 == "area" && $$2 ~ /^[0-9.]+$$/ { area = $$2 } \
	  section == "CELL USAGE" && $$3 == "cells" && $$1 ~ /^[0-9]+$$/ { cells = $$1 } \
	  section == "CELL USAGE" && $$NF ~ /^fake/ && $$1 ~ /^[0-9]+$$/ { macros += $$1 } \
	  END { \
	    if (area == "" || cells == "") { print "area report not parsed"; exit 1 } \
	    printf "area %s um2, %s cells, %d macros\n", area, cells, macros \
	  }' $(3)/area.rpt
endef

# $(call check-timing,folder,clocks)
define check-timing
	@awk -v clocks='$(2)' ' \
	  /^==== / { section = substr($$0, 6); seen[section] = 1; next } \
	  section ~ /^CLOCK / && $$2 == "slack" && $$1 ~ /^-?[0-9.]+$$/ { slack[substr(section, 7)] = $$1 } \
	  section == "SUMMARY" && $$1 == "worst" && $$2 == "slack" { worst = $$3 } \
	  section == "WORST PATHS" && $$2 == "slack" { paths++ } \
	  END { \
	    bad = 0; \
	    n = split(clocks, list, " "); \
	    for (i = 1; i <= n; i++) { \
	      c = list[i]; \
	      if (!(("CLOCK " c) in seen)) { print "missing section for " c; bad = 1; continue } \
	      if (!(c in slack)) { print "no slack for " c; bad = 1; continue } \
	      printf "%-10s worst setup slack %s ps\n", c, slack[c]; \
	      if (slack[c] + 0 < 0) bad = 1; \
	    } \
	    if (worst !~ /^-?[0-9.]+$$/) { print "no worst slack in the summary"; bad = 1 } \
	    else { printf "%-10s worst setup slack %s ps\n", "design", worst; if (worst + 0 < 0) bad = 1 } \
	    if (!("FAILING ENDPOINTS" in seen)) { print "missing section of failing endpoints"; bad = 1 } \
	    if (!paths) { print "no path in the path report"; bad = 1 } \
	    exit bad \
	  }' $(1)/timing.rpt || { echo "timing failed, see $(1)/timing.rpt"; exit 1; }
endef

# Fails on a missing netlist or report section, a negative or unreadable slack, a
# latch in the netlist, and a constraint that was not applied (SDC-002).
synth:
	$(call run-synth,$(SYNTH_TOP),$(SYNTH_LISTS),$(SYNTH_DIR),$(SYNTH_CLOCKS))
	$(call check-timing,$(SYNTH_DIR),$(SYNTH_CLOCKS))

# ---------------------------------------------------------------------------
# LAYOUT
# ---------------------------------------------------------------------------
# Each unit is synthesized alone, and its netlist and the SDC are put where the flow
# expects its own, so that make passes over the flow's synthesis (-o). Slack before
# layout is not checked here, since the flow buffers the wide macro address nets.
# The run fails on a flow error, a router DRC violation, or negative setup or hold
# slack, which the flow reports as the worst over both corners.
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(call run-synth,$*,rtl/$(patsubst bnt_%,%,$*).f,$(abspath $(PNR_DIR))/$*/synth,core_clk,$(abspath $(PNR_DIR))/$*/eq/in/stages)
	@top=$*; \
	router=$$(command -v $(ROUTER)) || { echo "no $(ROUTER) on PATH"; exit 1; }; \
	dir=$(abspath $(PNR_DIR))/$$top; \
	results=$$dir/results/asap7/$$top/base; \
	rm -rf $$dir/results $$dir/logs $$dir/reports $$dir/objects; \
	mkdir -p $$results; \
	cp $$dir/synth/$$top.v $$results/1_2_yosys.v; \
	cp $(SYNTH_SDC) $$results/1_2_yosys.sdc; \
	echo "layout of $$top in $$dir"; \
	start=$$(date +%s); \
	$(MAKE) -C $$dir -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$$top \
	  SYNTH_NETLIST_FILES=$$dir/synth/$$top.v OPENROAD_EXE=$$router \
	  NUM_CORES=$(JOBS) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
	  > $$dir/flow.log 2>&1 || { tail -30 $$dir/flow.log; echo "layout of $$top failed"; exit 1; }; \
	echo "run time $$(( $$(date +%s) - start )) s"; \
	python3 -c 'import json, sys; \
	  metrics = json.load(open(sys.argv[1])); \
	  route = json.load(open(sys.argv[2])); \
	  checks = [("setup slack", metrics.get("finish__timing__setup__ws"), lambda v: v >= 0), \
	            ("hold slack", metrics.get("finish__timing__hold__ws"), lambda v: v >= 0), \
	            ("flow errors", metrics.get("finish__flow__errors__count"), lambda v: v == 0), \
	            ("router DRC", route.get("detailedroute__route__drc_errors"), lambda v: v == 0)]; \
	  bad = [name for name, value, good in checks if value is None or not good(value)]; \
	  [print(f"{name:12} {value}") for name, value, good in checks]; \
	  sys.exit(1 if bad else 0)' \
	  $$dir/logs/asap7/$$top/base/6_report.json $$dir/logs/asap7/$$top/base/5_2_route.json \
	  || { echo "layout of $$top failed its checks"; exit 1; }
	$(call run-eqcheck,$*,rtl/$(patsubst bnt_%,%,$*).f,$(abspath $(PNR_DIR))/$*)

# $(call run-eqcheck,top,file list,unit folder)
# The routed netlist is proved against the RTL. The checker wants its inputs one
# folder below the folder it runs in, and only its exit code 0 is a pass.
define run-eqcheck
	@eq=$(3)/eq; \
	rm -f $$eq/in/ref.v* $$eq/in/routed.v; \
	$(SYNTH) ref --top $(1) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  -o $$eq/in/ref.v --findings $$eq/in/ref.found -f $(2) > $$eq/ref.log 2>&1 \
	  || { tail -20 $$eq/ref.log; echo "no reference for $(1)"; exit 1; }; \
	cp $(3)/results/asap7/$(1)/base/6_final.v $$eq/in/routed.v; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(patsubst %,'%',$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 600"; \
	} > $$eq/job.yaml; \
	start=$$(date +%s); \
	( cd $$eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ) \
	  || { tail -5 $$eq/eqcheck.log; echo "equivalence of $(1) not proved"; exit 1; }; \
	echo "routed $(1) equal to its RTL ($$(( $$(date +%s) - start )) s)"
endef
