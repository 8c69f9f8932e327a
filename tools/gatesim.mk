# Simulation of the synthesized netlist of the single build, outside CI

# Timing checks and specify paths of the cell models are off: the netlist runs in zero delay, from
# x in every flip-flop and macro word.
gate_sim_run = poppy sim -nospecify -f $(1) --top $(2) --seed $(3) $(4)
gate_sim_elab = poppy sim -nospecify --lint-only -f $(1) --top $(2)

GATE_BUILD := $(BUILD)/gate
GATE_NETLIST = $(SYN_BUILD)/top-single/$(TOP).v
GATE_TIMEOUT ?= 5400

# name, file list, top, seed, plusargs
GATE_TESTS := xstart:dv/gate/tb_gate_xstart.f:tb_gate_xstart:1: \
  e2e:dv/gate/tb_gate_single.f:tb_top:1:+TEST=e2e+HOPS=2+PERIOD_MIN=64+PERIOD_MAX=64+EQ_TAP=0+WATCHDOG=500000
gate_field = $(subst +, +,$(word $(2),$(subst :, ,$(filter $(1):%,$(GATE_TESTS)))))
GATE_RUNS := $(foreach test,$(GATE_TESTS),gate-$(firstword $(subst :, ,$(test))))

.PHONY: gate gate-netlist $(GATE_RUNS)

gate: gate-xstart gate-e2e
	@cat $(GATE_BUILD)/xstart/result $(GATE_BUILD)/e2e/result | tee $(GATE_BUILD)/summary.txt
	@! grep -qv " PASS " $(GATE_BUILD)/summary.txt

# The netlist takes another name, so that a shell with the top's name and parameter can hold it
gate-netlist: $(SYN_BUILD)/top-single/figures
	@rm -f $(GATE_RUNS:gate-%=$(GATE_BUILD)/%/result)
	@[ -s $(GATE_NETLIST) ] || { echo "no netlist $(GATE_NETLIST): run make synth-single first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@sed -e 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GATE_NETLIST) > $(GATE_BUILD)/$(TOP)_netlist.v
	@grep -q "^module $(TOP)_netlist(" $(GATE_BUILD)/$(TOP)_netlist.v || { echo "top module not found in $(GATE_NETLIST)"; exit 1; }

# One run under a wall-clock limit. PASS needs exit 0 and TEST PASSED in the log.
$(GATE_RUNS): gate-%: gate-netlist
	@folder=$(GATE_BUILD)/$*; mkdir -p $$folder; \
	list=$(call gate_field,$*,2); top=$(call gate_field,$*,3); seed=$(call gate_field,$*,4); \
	echo "gate $* ($$list, limit $(GATE_TIMEOUT) s)"; \
	start=$$(date +%s); status=0; \
	if ! $(call gate_sim_elab,$$list,$$top) > $$folder/elab.log 2>&1; then result=BUILD; \
	else \
	  timeout --kill-after=10 $(GATE_TIMEOUT) $(call gate_sim_run,$$list,$$top,$$seed,$(call gate_field,$*,5)) \
	    > $$folder/sim.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then result=TIMEOUT; \
	  elif [ $$status -eq 0 ] && grep -q "TEST PASSED" $$folder/sim.log; then result=PASS; \
	  else result=FAIL; fi; \
	fi; \
	printf "%-8s %8s %8d\n" $* $$result $$(( $$(date +%s) - start )) | tee $$folder/result; \
	[ $$result = PASS ] || tail -5 $$folder/sim.log $$folder/elab.log 2>/dev/null || true
