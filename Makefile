# Bitternut-HSR build and check targets. The commands of the simulator and the
# synthesis tool live in tools/flow.mk.

BUILD ?= build
JOBS  ?= $(shell nproc)

NODE_F   := rtl/bnt_node.f
MACROS_F := rtl/sim_macros.f
SHIPPED  := bnt_node:$(NODE_F) bnt_bqm:rtl/bqm.f bnt_dup:rtl/dup.f

.PHONY: all ci regress seeds lint lint-verilator lint-slang test elab model formal equiv coverage clean

all: lint elab test

include tools/flow.mk
include tools/synth.mk

# ---------------------------------------------------------------------------
# CI AND RELEASE RUNS
# ---------------------------------------------------------------------------
# CI runs the tests of dv/tests/ci.list, every proof and the mutant rows whose RTL file
# changed since the last full mutant run, all in one parallel make so that the long
# runs start first. The release run (regress) runs every target in full.
CI_LIST   := dv/tests/ci.list
SEED_LIST := dv/tests/seeds.list
CI_TESTS  := $(shell sed 's/\#.*//' $(CI_LIST) 2>/dev/null)

ci: lint elab
	@start=$$(date +%s); status=0; \
	rm -rf $(BUILD)/test $(BUILD)/formal $(BUILD)/mutants; \
	mkdir -p $(BUILD)/test $(BUILD)/formal $(BUILD)/mutants; \
	test -n "$(CI_TESTS)" || { echo "no test in $(CI_LIST)"; exit 1; }; \
	python3 dv/mutants/pick.py $(MUTANT_TABLE) README.md --out $(BUILD)/mutants/picked || exit 1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(CI_TESTS)) \
	  $$(sed 's/^/mutant-/' $(BUILD)/mutants/picked) $(addprefix formal-,$(FORMAL_NAMES)) || true; \
	python3 dv/scripts/ptp_residence.py $(BUILD)/test $(TESTLIST) --only $(CI_LIST) || status=1; \
	python3 dv/scripts/summarize.py $(BUILD)/test $(TESTLIST) --only $(CI_LIST) || status=1; \
	$(call formal_tally) || status=1; \
	python3 dv/mutants/tally.py $(BUILD)/mutants $(MUTANT_TABLE) --only $(BUILD)/mutants/picked || status=1; \
	echo "ci wall time $$(( $$(date +%s) - start )) s after lint and elab, JOBS=$(JOBS) on $$(nproc) cores"; \
	exit $$status

# Every line of dv/tests/seeds.list run at each seed of its range, as its own test.
seeds:
	@rm -rf $(BUILD)/seeds; mkdir -p $(BUILD)/seeds
	@python3 dv/scripts/seed_list.py $(SEED_LIST) $(TESTLIST) --out $(BUILD)/seeds/tests.list
	@$(MAKE) --no-print-directory -k -j$(JOBS) BUILD=$(BUILD)/seeds TESTLIST=$(BUILD)/seeds/tests.list \
	  $$(awk '!/^#/ && NF {print "test-" $$1}' $(BUILD)/seeds/tests.list) || true
	@python3 dv/scripts/summarize.py $(BUILD)/seeds/test $(BUILD)/seeds/tests.list

# Each step runs even when an earlier one failed, so that a release run reports them all.
regress:
	@start=$$(date +%s); failed=; \
	for step in lint elab test seeds formal mutants coverage; do \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	echo "regress wall time $$(( $$(date +%s) - start )) s, JOBS=$(JOBS) on $$(nproc) cores"; \
	if [ -n "$$failed" ]; then echo "regress failed:$$failed"; exit 1; fi; \
	echo "regress passed"

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "verilator -Wall $$top"; \
	  verilator --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt -f $(MACROS_F) -f $$list; \
	done

lint-slang:
	@mkdir -p $(BUILD); set -e; for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "slang $$top"; \
	  slang --top $$top -f $(MACROS_F) -f $$list > $(BUILD)/slang-$$top.log 2>&1 \
	    || { cat $(BUILD)/slang-$$top.log; exit 1; }; \
	  if grep -q "warning:" $(BUILD)/slang-$$top.log; then cat $(BUILD)/slang-$$top.log; exit 1; fi; \
	done

# ---------------------------------------------------------------------------
# PROTOCOL MODELS (outside CI)
# ---------------------------------------------------------------------------
MURPHI_MODELS := hsr_rules dup_pipeline

model: $(addprefix $(BUILD)/murphi/,$(addsuffix .ok,$(MURPHI_MODELS)))

$(BUILD)/murphi/%.ok: dv/murphi/%.m
	@mkdir -p $(@D)
	rumur --output $(BUILD)/murphi/$*.c $<
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/murphi/$* $(BUILD)/murphi/$*.c -lpthread
	timeout 300 $(BUILD)/murphi/$* > $(BUILD)/murphi/$*.log 2>&1 || { tail -40 $(BUILD)/murphi/$*.log; exit 1; }
	@tail -5 $(BUILD)/murphi/$*.log
	@touch $@

# ---------------------------------------------------------------------------
# FORMAL
# ---------------------------------------------------------------------------
# name:sby file under dv/formal:task. A run passes only on a PASS status, so a
# failed, undecided or broken proof and an unreached cover all fail.
FORMAL_RUNS := dup_once:dup/fv_dup_once:bmc dup_cover:dup/fv_dup_once:cover \
               own_frame:own/fv_own_frame:prove own_cover:own/fv_own_frame:cover \
               cut_key:own/fv_own_frame:cut_key \
               fifo_mem:fifo/fv_fifo:mem fifo_reg:fifo/fv_fifo:reg fifo_cover:fifo/fv_fifo:cover \
               nt_unique:nt/fv_node_table:prove nt_cover:nt/fv_node_table:cover \
               cell_alloc:cell/fv_cell_alloc:bmc cell_cover:cell/fv_cell_alloc:cover \
               ctx_owner:ctx/fv_tc_ctx:prove ctx_cover:ctx/fv_tc_ctx:cover ctx_spacing:ctx/fv_tc_ctx:spacing
FORMAL_NAMES := $(foreach run,$(FORMAL_RUNS),$(firstword $(subst :, ,$(run))))

# A missing result counts as a failure.
formal_tally = pass=0; fail=0; for name in $(FORMAL_NAMES); do \
	  if grep -q "^PASS " $(BUILD)/formal/$$name.result 2>/dev/null; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "formal $$name failed or did not run"; fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; test $$fail -eq 0

formal:
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_NAMES)); \
	echo "formal wall time $$(( $$(date +%s) - start )) s, JOBS=$(JOBS) on $$(nproc) cores"; \
	$(call formal_tally)

formal-%: force
	@set -- $$(echo "$(FORMAL_RUNS)" | tr ' ' '\n' | awk -F: -v n=$* '$$1 == n {print $$2, $$3}'); \
	test -n "$$1" || { echo "no formal run $*"; exit 1; }; \
	out=$(abspath $(BUILD))/formal; mkdir -p $$out; begin=$$(date +%s); \
	if (cd dv/formal/$$(dirname $$1) && sby -f -d $$out/$* $$(basename $$1).sby $$2) \
	     > $$out/$*.log 2>&1 && grep -q "^PASS" $$out/$*/status; \
	then status=PASS; else status=FAIL; fi; \
	echo "$$status $* $$(( $$(date +%s) - begin )) s" | tee $$out/$*.result; \
	test $$status = PASS

# ---------------------------------------------------------------------------
# EQUIVALENT MUTANTS (outside CI: the first nine took about 40 minutes)
# ---------------------------------------------------------------------------
# Every proof starts from a fresh copy in BUILD. The proof files name their copy
# under build/equiv, which is moved to BUILD here.
EQUIV_MUTANTS := M17 M22 M30 M33 M36 M42 M44 M49 M54 M56 M65 M67 M71 M73 M77 M95 M97 M102

equiv:
	@rm -rf $(BUILD)/equiv $(BUILD)/eqy; mkdir -p $(BUILD)/equiv
	@set -e; for mutant in $(EQUIV_MUTANTS); do \
	  python3 dv/mutants/apply.py dv/mutants/mutants.tsv $$mutant $(BUILD)/equiv/$$mutant; \
	  sed 's|build/equiv/|$(BUILD)/equiv/|g' dv/mutants/equiv/$$mutant.eqy > $(BUILD)/equiv/$$mutant.eqy; \
	  eqy -f -j $(JOBS) -d $(BUILD)/eqy/$$mutant $(BUILD)/equiv/$$mutant.eqy; \
	done

# ---------------------------------------------------------------------------
# LAYOUT (outside CI)
# ---------------------------------------------------------------------------
# make pnr lays out the whole node. Every unit that bnt_node instantiates can also be
# laid out alone (make pnr-UNIT, or all of them with make pnr-units), as TOP:FILE_LIST.
# The parameterized units are laid out with their defaults, which are those of ring
# port A.
PNR_UNITS := bnt_rx_mac:rtl/rx.f bnt_rx_parser:rtl/rx.f \
             bnt_axis_rx:rtl/axis.f bnt_axis_tx:rtl/axis.f \
             bnt_fwd:rtl/fwd.f bnt_bqm:rtl/bqm.f bnt_dup:rtl/dup.f \
             bnt_node_table:rtl/sup.f bnt_sup:rtl/sup.f \
             bnt_tc:rtl/tc.f bnt_pdelay:rtl/pdelay.f bnt_frame_gen:rtl/frame_gen.f \
             bnt_bmca:rtl/bmca.f bnt_servo:rtl/servo.f \
             bnt_time_base:rtl/time.f bnt_pulse_gen:rtl/time.f bnt_regs:rtl/regs.f \
             bnt_tx_path:rtl/tx.f bnt_tx_mac:rtl/tx.f
# The whole node
PNR_NODE  := bnt_node:$(NODE_F)

# ---------------------------------------------------------------------------
# GATE LEVEL (outside CI)
# ---------------------------------------------------------------------------
# The netlist takes tb_node's reboot interval, since the reset wait of the test
# counts it in core cycles. The first run starts from a random two-state value,
# the second from unknown registers and checks that the control outputs are known
# in every cycle after reset. Both send the directed frames of basic_danh and a
# short random mix, because the netlist runs some thousand times slower than the RTL.
GATE_REBOOT  := 4000
GATE_PARAMS  := REBOOT_CYCLES=$(GATE_REBOOT)
GATE_RUNS    := danh:random:basic_danh danh_x:x:basic_danh
GATE_PLUSARGS_danh   := +FRAMES=2
GATE_PLUSARGS_danh_x := +FRAMES=2
GATE_TIMEOUT ?= 14400

# ---------------------------------------------------------------------------
# COVERAGE (Verilator line, branch and cover points of the RTL)
# ---------------------------------------------------------------------------
# The tests of dv/coverage/runs.list, with the exclusions of
# dv/coverage/exclusions.tsv. Fails below 90% of lines or branches, or when a
# build or a run fails.
coverage:
	python3 dv/scripts/coverage.py --build $(BUILD) --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
