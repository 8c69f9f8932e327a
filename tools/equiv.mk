# Equivalence of routed netlists with the RTL, outside CI

EQ_TOOLS := eqcheck
EQ_BUILD := $(BUILD)/equiv
EQ_RUNS ?= $(PNR_RUNS)
EQ_TIMEOUT ?= 3600
EQ_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# Findings of the reference that need golden_x: dont_care (an x in the RTL may be any value)
EQ_X_FINDINGS := x|undriven|full_case|parallel_case

.PHONY: equiv $(addprefix equiv-,$(EQ_RUNS))

equiv: $(addprefix equiv-,$(EQ_RUNS))
	@{ printf "%-22s %6s %8s %-10s\n" run status seconds golden_x; \
	  cat $(foreach run,$(EQ_RUNS),$(EQ_BUILD)/$(run)/figures); } | tee $(EQ_BUILD)/summary.txt
	@! grep -qv " PASS " $(foreach run,$(EQ_RUNS),$(EQ_BUILD)/$(run)/figures)

# eqcheck refuses inputs in its working folder and paths through links, so the run works in the
# real folder with copies of its inputs one folder below. Only exit 0 passes.
$(addprefix equiv-,$(EQ_RUNS)): equiv-%:
	@rm -f $(EQ_BUILD)/$*/figures; netlist=$(call pnr_results,$*)/6_final.v; synthesis=$(SYN_BUILD)/$*; \
	for file in $$netlist $$synthesis/ref.v $$synthesis/ref.v.boxes $$synthesis/ref.findings $$synthesis/stages/hints.lec; do \
	  [ -s $$file ] || { echo "equiv $*: $$file missing, run make synth-units and make pnr first"; exit 1; }; \
	done; \
	folder=$$(realpath -m $(EQ_BUILD)/$*); rm -rf $$folder && mkdir -p $$folder/in; \
	cp $$netlist $$folder/in/netlist.v; \
	cp -r $$synthesis/ref.v $$synthesis/ref.v.boxes $$synthesis/stages $$folder/in/; \
	golden_x=free; \
	if awk '{print $$1}' $$synthesis/ref.findings | grep -qxE "$(EQ_X_FINDINGS)"; then \
	  golden_x=dont_care; fi; \
	top=$(call pnr_top,$*); \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$top'"; \
	  echo "verilog_design2_top: '$$top'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(EQ_LIBS) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	  echo "threads: $(JOBS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $$folder/job.yaml; \
	echo "equiv $* in $(EQ_BUILD)/$* (limit $(EQ_TIMEOUT) s)"; \
	start=$$(date +%s); status=0; \
	( cd $$folder && timeout --kill-after=30 $$(( $(EQ_TIMEOUT) + 60 )) $(EQ_TOOLS) --config job.yaml ) \
	  > $$folder/run.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then result=TIMEOUT; \
	elif [ $$status -eq 0 ] && grep -q "Verdict: EQUIVALENT (exit 0)" $$folder/run.log; then result=PASS; \
	else result=FAIL; fi; \
	rm -rf $$folder/in/stages; \
	printf "%-22s %6s %8s %-10s\n" $* $$result $$seconds $$golden_x | tee $$folder/figures; \
	[ $$result = PASS ] || grep -m3 "Verdict\|error" $$folder/run.log || true
