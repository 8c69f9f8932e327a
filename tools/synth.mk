# Synthesis at the slow corner and the layout flow, both outside CI

SYN_TOOLS := gatesyn
SYN_BUILD := $(BUILD)/syn
SYN_THREADS ?= $(JOBS)
SYN_PATHS ?= 20
SYN_TIMEOUT ?= 1800
# Probes of the margin: SYN_SEED draws the cells in another order, as any change of the text does,
# and SYN_BUILD_PERIOD builds for that period (1000000 builds for area alone) while the reports
# still time against the SDC. Both keep their defaults in every run that the documents quote as
# make synth or make synth-units.
SYN_SEED ?= 0
SYN_BUILD_PERIOD ?=
SYN_SDC := syn/blx_ofdm_rx.sdc
SYN_UNIT_SDC := syn/blx_unit.sdc

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macros' Liberty comes last because the first file sets the time unit
SYN_COMMON_ARGS := $(addprefix -lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
  $(foreach cell,$(SYN_DONT_USE),-dont_use '$(cell)') -define BLX_USE_MACROS -threads $(SYN_THREADS) -paths $(SYN_PATHS) \
  -seed $(SYN_SEED) $(if $(SYN_BUILD_PERIOD),-period $(SYN_BUILD_PERIOD))

# Units as name:folder:top. Those with NUM_ANTENNAS are built for both builds. rsync and ctrl hold
# the top's own logic, so the units together hold every cell of the design.
SYN_UNITS := rsync:common:blx_reset_sync ctrl:common:blx_rx_ctrl ingest:ingest:blx_ingest \
  sample_buf:ingest:blx_sample_buf hop:hop:blx_hop_seq sched:sched:blx_scheduler acq:acq:blx_acq_pool track:track:blx_tracking fft:fft:blx_fft \
  eq:eq:blx_equalizer out:out:blx_demapper regs:regs:blx_regfile
SYN_ANTENNA_UNITS := hop sched acq track fft eq regs
SYN_UNIT_FILTER ?= $(foreach unit,$(SYN_UNITS),$(word 1,$(subst :, ,$(unit))))
syn_unit_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(SYN_UNITS))))
SYN_UNIT_RUNS := $(foreach name,$(SYN_UNIT_FILTER),$(if $(filter $(name),$(SYN_ANTENNA_UNITS)),\
  $(name)-single $(name)-diversity,$(name)-single))

# One run (folder, top, sources and options). A report that lacks a section or a figure fails the run.
define syn_run
	@mkdir -p $(1) && rm -f $(1)/figures
	@echo "synth $(2) in $(1)"
	@status=0; TMPDIR=/tmp timeout --kill-after=30 $(SYN_TIMEOUT) gatesyn tools/synth.tcl -top $(2) -out $(1) \
	  $(3) $(SYN_COMMON_ARGS) > $(1)/synth.rpt 2> $(1)/synth.log || status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then echo "synth $(2) TIMEOUT after $(SYN_TIMEOUT) s"; exit 1; fi; \
	[ $$status -eq 0 ] || { tail -20 $(1)/synth.log; echo "synth $(2) FAILED"; exit 1; }
	@missing=0; \
	for section in results "worst setup slack" endpoints "failing endpoints" "worst path" memories "design rules" cells estimate end; do \
	  grep -qx "== $$section" $(1)/synth.rpt || { echo "report section '$$section' missing"; missing=1; }; \
	done; \
	for figure in cells registers area "worst slack"; do \
	  grep -Eq "^$$figure -?[0-9]" $(1)/synth.rpt || { echo "figure '$$figure' missing"; missing=1; }; \
	done; \
	grep -q "FLOW-040" $(1)/synth.log || { echo "layout estimate missing"; missing=1; }; \
	[ -s $(1)/$(2).v ] || { echo "netlist missing"; missing=1; }; \
	[ $$missing -eq 0 ] || { echo "synth $(2) FAILED: incomplete report in $(1)"; exit 1; }
	@awk -v name=$(notdir $(1)) -v top=$(2) ' \
	  FNR == NR && /^cells / && !cells { cells = $$2 } \
	  FNR == NR && /^registers / && !regs { regs = $$2 } \
	  FNR == NR && /^area / && !area { area = $$2 } \
	  FNR == NR && /^worst slack / && !slack { slack = $$3 } \
	  FNR == NR && /^== / { section = $$0 } \
	  FNR == NR && section == "== failing endpoints" && /^Endpoint / { failing++ } \
	  FNR != NR && /\[FLOW-040\]/ { \
	    estimate = "n/a"; \
	    if (match($$0, /with -?[0-9.]+ ps to spare/)) { split(substr($$0, RSTART, RLENGTH), word, " "); estimate = word[2] } \
	    else if (match($$0, /by -?[0-9.]+ ps/)) { split(substr($$0, RSTART, RLENGTH), word, " "); estimate = "-" word[2] } \
	  } \
	  END { printf "%-22s %-16s %9s %9s %11s %11s %9s %8d\n", name, top, cells, regs, area, slack, estimate, failing }' \
	  $(1)/synth.rpt $(1)/synth.log > $(1)/figures
	@cat $(1)/figures
endef

SYN_HEADER := printf "%-22s %-16s %9s %9s %11s %11s %9s %8s\n" run top cells registers "area um2" "slack ps" \
  "est. ps" failing

.PHONY: synth synth-units $(addprefix synth-,$(BUILDS)) $(addprefix synth-unit-,$(SYN_UNIT_RUNS))

# Whole design, both builds, and every unit on its own, whose netlists make pnr lays out
synth: $(addprefix synth-,$(BUILDS)) synth-units
	@{ $(SYN_HEADER); cat $(foreach build,$(BUILDS),$(SYN_BUILD)/top-$(build)/figures) \
	  $(foreach run,$(SYN_UNIT_RUNS),$(SYN_BUILD)/unit-$(run)/figures); } | tee $(SYN_BUILD)/summary.txt

# The whole design must meet its clock in the netlist: negative slack or a failing endpoint fails
# the run. A unit's netlist slack is timed against the harsher unit SDC, and its layout decides.
$(addprefix synth-,$(BUILDS)): synth-%: filelists
	$(call syn_run,$(SYN_BUILD)/top-$*,$(TOP),-f rtl/build_$*.f -sdc $(SYN_SDC))
	@awk '{ if ($$6 !~ /^-?[0-9.]+$$/ || $$6 < 0 || $$8 != 0) exit 1 }' $(SYN_BUILD)/top-$*/figures \
	  || { echo "synth top-$* FAILED: negative slack or failing endpoints in the netlist"; exit 1; }

# Units one by one; SYN_UNIT_FILTER="fft eq" picks some
synth-units: $(addprefix synth-unit-,$(SYN_UNIT_RUNS))
	@{ $(SYN_HEADER); cat $(foreach run,$(SYN_UNIT_RUNS),$(SYN_BUILD)/unit-$(run)/figures); } \
	  | tee $(SYN_BUILD)/units.txt

# Units share packages and blocks, so every unit reads all unit lists
SYN_UNIT_LISTS ?= $(UNITS)
run_unit = $(firstword $(subst -, ,$*))
run_antennas = $(if $(filter %-diversity,$*),2,1)

$(addprefix synth-unit-,$(SYN_UNIT_RUNS)): synth-unit-%:
	$(call syn_run,$(SYN_BUILD)/unit-$*,$(call syn_unit_field,$(run_unit),3),-source rtl/blx_pkg.sv \
	  -F rtl/common/common.f $(foreach list,$(SYN_UNIT_LISTS),-F rtl/$(list)/$(list).f) -sdc $(SYN_UNIT_SDC) \
	  $(if $(filter $(run_unit),$(SYN_ANTENNA_UNITS)),-param NUM_ANTENNAS=$(run_antennas)) -reference 1)

# Layout in the stock OpenROAD-flow-scripts with the router in place of openroad. The whole design
# is far over 40,000 cells, so make pnr lays out every unit run of make synth-units, each from its
# own netlist, proves each routed netlist equal to its RTL (tools/equiv.mk) and runs the netlist of
# make synth-single from x (tools/gatesim.mk). PNR_RUNS="unit-fft-single top-single" picks runs.
# A run whose netlist is missing synthesizes it first. Every layout runs to its end, and make pnr
# fails when one of them, one proof or one netlist test does not pass or leaves no figures. A
# passing layout keeps only its final results, since the stages' databases take about three
# quarters of its disk (3.5 GB of 4.9 GB in the diversity acquisition pool).
PNR_BUILD := $(BUILD)/pnr
PNR_RUNS ?= $(addprefix unit-,$(SYN_UNIT_RUNS))
PNR_TIMEOUT ?= 5400
PNR_TOOLS := laypnr

.PHONY: pnr pnr-layouts $(addprefix pnr-,$(PNR_RUNS))

# The results of earlier proofs and netlist tests go first. A test whose netlist fails to
# synthesize is then never run, and shows as NONE instead of its old PASS.
pnr: pnr-layouts
	@rm -f $(foreach run,$(PNR_RUNS),$(EQ_BUILD)/$(run)/figures) $(GATE_RUNS:gate-%=$(GATE_BUILD)/%/result)
	@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(PNR_RUNS)) $(GATE_RUNS) EQ_RUNS="$(PNR_RUNS)" || true
	@{ cat $(PNR_BUILD)/layouts.txt; echo; printf "%-22s %6s %8s %-10s\n" run status seconds golden_x; \
	  for run in $(PNR_RUNS); do cat $(EQ_BUILD)/$$run/figures 2>/dev/null || printf "%-22s %6s\n" $$run NONE; done; \
	  echo; for test in $(GATE_RUNS:gate-%=%); do \
	    cat $(GATE_BUILD)/$$test/result 2>/dev/null || printf "%-8s %8s\n" $$test NONE; done; } \
	  | tee $(PNR_BUILD)/summary.txt
	@failed=0; \
	for file in $(foreach run,$(PNR_RUNS),$(PNR_BUILD)/$(run)/figures $(EQ_BUILD)/$(run)/figures) \
	  $(foreach test,$(GATE_RUNS:gate-%=%),$(GATE_BUILD)/$(test)/result); do \
	  grep -q " PASS " $$file 2>/dev/null || { echo "not passed: $$file"; failed=1; }; \
	done; \
	[ $$failed -eq 0 ] && echo "pnr: every layout, proof and netlist test passed"

# Layouts alone, with their table
pnr-layouts: $(addprefix pnr-,$(PNR_RUNS))
	@{ printf "%-22s %6s %9s %6s %6s %9s %9s %9s %9s %9s %9s %9s %9s\n" run status unrouted drc faults \
	  "WC setup" "WC hold" "BC setup" "BC hold" "WC recov" "WC remov" "BC recov" "BC remov"; \
	  for run in $(PNR_RUNS); do cat $(PNR_BUILD)/$$run/figures 2>/dev/null || printf "%-22s %6s\n" $$run NONE; done; } \
	  | tee $(PNR_BUILD)/layouts.txt

# A missing netlist is synthesized by its own target
$(SYN_BUILD)/top-%/figures:
	@$(MAKE) --no-print-directory synth-$*
$(SYN_BUILD)/unit-%/figures:
	@$(MAKE) --no-print-directory synth-unit-$* SYN_UNIT_FILTER=$(firstword $(subst -, ,$*))

# The flow's synthesis step only copies the netlist, and -o keeps make from running it again. The
# flow's make must not inherit this make's jobserver and command-line variables.
pnr_top = $(shell awk '{print $$2}' $(SYN_BUILD)/$(1)/figures 2>/dev/null)
pnr_sdc = $(if $(filter top-%,$(1)),$(SYN_SDC),$(SYN_UNIT_SDC))
pnr_results = $(abspath $(PNR_BUILD))/$(1)/results/asap7/$(1)/base

$(addprefix pnr-,$(PNR_RUNS)): pnr-%: $(SYN_BUILD)/%/figures
	@rm -rf $(PNR_BUILD)/$* && mkdir -p $(call pnr_results,$*)
	@cp $(SYN_BUILD)/$*/$(call pnr_top,$*).v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(call pnr_sdc,$*) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "pnr $* in $(PNR_BUILD)/$* (limit $(PNR_TIMEOUT) s)"
	@status=0; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout --kill-after=30 $(PNR_TIMEOUT) \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(PNR_BUILD))/$* OPENROAD_EXE=$$(command -v $(PNR_TOOLS)) NUM_CORES=$(JOBS) \
	  BLX_TOP=$(call pnr_top,$*) BLX_RUN=$* BLX_NETLIST=$(abspath $(SYN_BUILD))/$*/$(call pnr_top,$*).v \
	  BLX_SDC=$(CURDIR)/$(call pnr_sdc,$*) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || status=$$?; \
	$(call pnr_figures,$*,$$status)
	@! grep -q " PASS " $(PNR_BUILD)/$*/figures || rm -f $(call pnr_results,$*)/[1-5]_*.odb \
	  $(call pnr_results,$*)/6_1_* $(call pnr_results,$*)/route.guide

# PASS needs a finished flow, every net routed, no router DRC, no constraint fault (a port without
# its minimum or maximum delay, an unclocked register or a loop) and no negative slack at either
# corner, recovery and removal of the asynchronous clears included. A missing figure fails.
define pnr_figures
	reports=$(PNR_BUILD)/$(1)/reports/asap7/$(1)/base; \
	if [ $(2) -eq 124 ] || [ $(2) -eq 137 ]; then status=TIMEOUT; \
	elif [ $(2) -ne 0 ] || [ ! -s $$reports/blx_signoff.rpt ]; then status=FAIL; \
	else status=PASS; fi; \
	drc=$$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' \
	  $(PNR_BUILD)/$(1)/logs/asap7/$(1)/base/5_2_route.log 2>/dev/null | tail -1 || true); \
	figure() { awk -v key="$$1" -v corner="$${2:-}" '$$1 == key && (corner == "" || $$2 == corner) {print $$NF}' \
	  $$reports/blx_signoff.rpt 2>/dev/null || true; }; \
	unrouted=$$(figure unrouted_nets); faults=$$(figure constraint_faults); \
	values="$${unrouted:-n/a} $${drc:-n/a} $${faults:-n/a} $$(for key in "setup_slack WC" "hold_slack WC" "setup_slack BC" "hold_slack BC" \
	  "recovery_slack WC" "removal_slack WC" "recovery_slack BC" "removal_slack BC"; do \
	  value=$$(figure $$key); echo -n "$${value:-n/a} "; done)"; \
	if [ $$status = PASS ] && ! echo "$$values" | awk '{ for (i = 4; i <= 11; i++) if ($$i !~ /^-?[0-9.]+$$/ || $$i < 0) exit 1; \
	  exit !($$1 == 0 && $$2 == 0 && $$3 == 0) }'; then \
	  status=FAIL; fi; \
	printf "%-22s %6s %9s %6s %6s %9s %9s %9s %9s %9s %9s %9s %9s\n" $(1) $$status $$values | tee $(PNR_BUILD)/$(1)/figures
endef
