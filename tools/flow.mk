# Commands of the simulator (Poppy) and the synthesis tool (gatesyn), included by
# the top Makefile. Nothing outside tools/ names them.

SIM      ?= poppy
SYNTH    ?= gatesyn
TESTLIST := dv/tests/tests.list
# Lines with their own wall-clock limit run longest, then the ring, QuadBox and LAN
# tops, so their tests start first.
TESTS    := $(shell awk '!/^[[:space:]]*\#/ && NF { if ($$0 ~ /[+]WALL_LIMIT_S=/) longest = longest " " $$1; \
              else if ($$2 ~ /^tb_(clock_lan|ring|quad)$$/) first = first " " $$1; \
              else rest = rest " " $$1 } END { print longest first rest }' $(TESTLIST) 2>/dev/null)

.PHONY: test elab force

# ---------------------------------------------------------------------------
# SIMULATION
# ---------------------------------------------------------------------------
# tests.list columns: name top seed expect [plusargs..]; expect is "pass", or
# "known" for a listed known issue, which runs and is reported but does not fail.
# The plusarg +RANDOM_STATE starts the design from a random two-state value, and
# +WALL_LIMIT_S sets the wall-clock limit of the run (default 2,400 s), which only
# the longest regression lines need. The simulator ignores both.
test:
	@rm -rf $(BUILD)/test; mkdir -p $(BUILD)/test
	@test -s $(TESTLIST) || { echo "no test list $(TESTLIST)"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TESTS)) || true
	@status=0; python3 dv/scripts/ptp_residence.py $(BUILD)/test $(TESTLIST) || status=1; \
	python3 dv/scripts/summarize.py $(BUILD)/test $(TESTLIST) || status=1; exit $$status

test-%: force
	@set -- $$(awk -v n=$* '$$1 == n' $(TESTLIST)); \
	name=$$1; top=$$2; seed=$$3; expect=$$4; shift 4; \
	out=$(BUILD)/test/$$name; mkdir -p $$out; \
	case $$top in \
	  tb_bqm) dut=bnt_bqm; files="-f $(MACROS_F) -f rtl/bqm.f -f dv/bqm/tb.f" ;; \
	  tb_dup) dut=bnt_dup; files="-f $(MACROS_F) -f rtl/dup.f -f dv/dup/tb.f" ;; \
	  tb_node_table) dut=bnt_node_table; files="-f $(MACROS_F) -f dv/sup/tb_node_table.f" ;; \
	  tb_tc)  dut=bnt_tc; files="-f $(MACROS_F) -f dv/tc/tb.f" ;; \
	  tb_servo) dut=bnt_servo; files="-f $(MACROS_F) -f dv/servo/tb.f" ;; \
	  tb_tx_path) dut=bnt_tx_path; files="-f $(MACROS_F) -f dv/tx/tb.f" ;; \
	  tb_sup) dut=bnt_sup; files="-f $(MACROS_F) -f dv/sup/tb_sup.f" ;; \
	  tb_regs) dut=bnt_regs; files="-f $(MACROS_F) -f dv/regs/tb.f" ;; \
	  *)      dut=bnt_node; files="-f $(MACROS_F) -f $(NODE_F) -f dv/tb/tb.f dv/model/bnt_model.c -Isw -Idv/model" ;; \
	esac; \
	state=; case " $$* " in *" +RANDOM_STATE "*) \
	  state="--two-state=random:$$seed --two-state-module $$dut" ;; esac; \
	limit=2400; for word in "$$@"; do case $$word in +WALL_LIMIT_S=*) limit=$${word#*=} ;; esac; done; \
	start=$$(date +%s); \
	if timeout $$limit $(SIM) sim $$files $$state --top $$top --seed $$seed +out_dir=$$out "$$@" > $$out/sim.log 2>&1; \
	then status=PASS; else status=FAIL; fi; \
	if [ $$status = PASS ] && ls $$out/*.pcap > /dev/null 2>&1; then \
	  python3 dv/scripts/check_pcap.py $$out > $$out/pcap.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ] && ls $$out/servo_*.csv > /dev/null 2>&1; then \
	  python3 dv/scripts/servo_compare.py $$out > $$out/servo.log 2>&1 || status=FAIL; \
	fi; \
	echo "$$name $$expect $$status $$(( $$(date +%s) - start ))" > $$out/result; \
	echo "$$status $$name ($$expect)"

force:

# ---------------------------------------------------------------------------
# SYNTHESIS LINT
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(SYNTH) lint --top bnt_node --rules chip --no-latches \
	  $(addprefix --ours ,$(shell cat $(MACROS_F))) -f $(NODE_F) > $(BUILD)/elab/lint.log 2>&1 \
	  || { cat $(BUILD)/elab/lint.log; exit 1; }
	@cat $(BUILD)/elab/lint.log

# ---------------------------------------------------------------------------
# MUTANTS
# ---------------------------------------------------------------------------
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS   := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE) 2>/dev/null)

.PHONY: mutants

mutants:
	@rm -rf $(BUILD)/mutants; mkdir -p $(BUILD)/mutants
	@test -s $(MUTANT_TABLE) || { echo "no mutant table $(MUTANT_TABLE)"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix mutant-,$(MUTANT_IDS)) || true
	@python3 dv/mutants/tally.py $(BUILD)/mutants $(MUTANT_TABLE)

# A row whose test is listed known is planted but not run, so its unit's share joins once
# the test passes.
mutant-%: force
	@mkdir -p $(BUILD)/mutants/$*; \
	name=$$(awk -F'\t' -v id=$* '$$1 == id {print $$7}' $(MUTANT_TABLE)); \
	expect=$$(awk -v n=$$name '$$1 == n {print $$4}' $(TESTLIST)); \
	if [ -z "$$expect" ]; then echo "$$name" > $(BUILD)/mutants/$*/notest; exit 0; fi; \
	python3 dv/mutants/apply.py $(MUTANT_TABLE) $* $(BUILD)/mutants/$*/tree; \
	test -e $(BUILD)/mutants/$*/stale && exit 0; \
	if [ "$$expect" = known ]; then echo "$$name" > $(BUILD)/mutants/$*/pending; exit 0; fi; \
	$(MAKE) --no-print-directory -C $(BUILD)/mutants/$*/tree test-$$name BUILD=build JOBS=1 > /dev/null 2>&1; \
	echo "$* $$name done"
