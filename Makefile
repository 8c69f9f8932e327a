# Bellatrix-OFDM receiver: lint, tests, elaboration and mutant runs

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
BUILDS := single diversity
UNITS := ingest hop sched acq track fft eq out regs
TOP := blx_ofdm_rx
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900

# The synthesis include comes first, since the others take their default runs from its lists
include tools/synth.mk $(filter-out tools/synth.mk,$(sort $(wildcard tools/*.mk)))
include formal/formal.mk

COMMON_MODULES := blx_ram_1r1w blx_ram_1rw blx_sync_fifo blx_rr_arbiter blx_reset_sync \
  blx_init_seq blx_rx_ctrl blx_cordic_vec blx_axis_checker blx_axil_checker
COMMON_LIST := rtl/blx_pkg.sv -F rtl/common/common.f
# Hop-set sub-units, also linted and read alone from the short list that their unit benches read
HOPSET_MODULES := blx_hop_set_select blx_hop_quality
HOPSET_LIST := $(COMMON_LIST) -F rtl/hop/hopset.f
VERILATOR_LINT := verilator --lint-only --quiet -Wall lint/verilator.vlt
SLANG_LINT := slang --quiet

.PHONY: all check-tools filelists lint lint-common lint-hopset $(addprefix lint-,$(BUILDS)) test \
  elab elab-hopset $(addprefix elab-,$(BUILDS)) mutants float-ddt float-erase clean

all: lint test elab

check-tools:
	@for tool in verilator slang python3 shuf $(SIM_TOOLS) $(ELAB_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Every unit list must exist before a whole build can be read
filelists:
	@missing=0; \
	for unit in $(UNITS); do \
	  [ -f rtl/$$unit/$$unit.f ] || { echo "missing unit file list rtl/$$unit/$$unit.f"; missing=1; }; \
	done; \
	exit $$missing

# Lint: the shared blocks and the hop-set sub-units one by one, then each build whole, with and
# without the checkers
lint: lint-common lint-hopset $(addprefix lint-,$(BUILDS))

lint-common:
	@for module in $(COMMON_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR_LINT) lint/verilator_checkers.vlt $(COMMON_LIST) --top-module $$module; \
	  $(SLANG_LINT) $(COMMON_LIST) --top $$module; \
	done

lint-hopset:
	@for module in $(HOPSET_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR_LINT) lint/hopset.vlt -DSYNTHESIS $(HOPSET_LIST) --top-module $$module; \
	  $(VERILATOR_LINT) lint/hopset.vlt lint/verilator_checkers.vlt $(HOPSET_LIST) --top-module $$module; \
	  $(SLANG_LINT) $(HOPSET_LIST) --top $$module; \
	done

$(addprefix lint-,$(BUILDS)): lint-%: filelists
	@echo "lint $* build"
	$(VERILATOR_LINT) -DSYNTHESIS -f rtl/build_$*.f --top-module $(TOP)
	$(VERILATOR_LINT) lint/verilator_checkers.vlt -f rtl/build_$*.f --top-module $(TOP)
	$(SLANG_LINT) -f rtl/build_$*.f --top $(TOP)

# Tests: every dv/unit/*/tb.f with each seed of its seeds file, and the lines of dv/top/tests.txt
# ("<name> <tb.f> <top> <seed> [random-init:<module>] [plusargs]"). TEST=<name> runs one test alone.
# A seeds line "<seed> random-init:<module>" runs the unit once more, as run init<seed>, with that
# module's flops started from random values. The marker is not a plusarg, so other simulators
# running the same lists ignore it.
UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
seeds_lines = sed -e 's/\#.*//' dv/unit/$(1)/seeds 2>/dev/null
unit_seeds = $(or $(shell $(call seeds_lines,$(1)) | awk '!/random-init:/ {print}'),1)
unit_init_seeds = $(shell $(call seeds_lines,$(1)) | awk '/random-init:/ {print "init" $$1}')
UNIT_RUNS := $(foreach test,$(UNIT_TESTS),$(foreach seed,$(call unit_seeds,$(test)) $(call unit_init_seeds,$(test)),unit/$(test)/$(seed)))
TOP_RUNS := $(shell [ -f dv/top/tests.txt ] && awk '!/^[[:space:]]*(\#|$$)/ {print "top/" $$1 "/" $$4}' dv/top/tests.txt)
TEST_RUNS := $(if $(TEST),$(filter unit/$(TEST)/% top/$(TEST)/%,$(UNIT_RUNS) $(TOP_RUNS)),$(UNIT_RUNS) $(TOP_RUNS))

# Runs start longest first, by the seconds that scripts/run_times.txt gives them, so that the last
# runs to start are short and every job slot stays busy to the end. A run missing from the table
# starts first, because its length is not known. The summary keeps the order of TEST_RUNS.
RUN_TIMES := scripts/run_times.txt
TEST_ORDER := $(shell printf '%s\n' $(TEST_RUNS) | awk -v table=$(or $(wildcard $(RUN_TIMES)),/dev/null) \
  'FILENAME == table { if (!/^\#/) seconds[$$1] = $$2; next } { print ($$1 in seconds ? seconds[$$1] : 1e9), FNR, $$1 }' \
  $(or $(wildcard $(RUN_TIMES)),/dev/null) - | sort -k1,1gr -k2,2n | cut -d' ' -f3)

# The simulator may keep the files that a run writes apart from the tree, so that runs which share
# a build folder never meet. These tests write files during the run for the float model, which
# reads them through $system, so their runs are made in place, with every file written into the
# tree. A top-level line is picked by one of its plusargs and a unit by its folder.
IN_PLACE_PLUSARGS := +TEST=evm +TEST=erase_tone +TEST=erase_burst +TRACK_CHECK=float
IN_PLACE_UNITS := ref_model
top_mode = $(if $(filter $(IN_PLACE_PLUSARGS),$(call top_plusargs,$(1),$(2))),in-place)
unit_mode = $(if $(filter $(IN_PLACE_UNITS),$(1)),in-place)

# One run: elaborate, simulate under a wall-clock limit, and leave PASS, FAIL, BUILD or TIMEOUT in
# its result file, and its wall time in its seconds file. The run itself never fails make, so the
# summary sees every run. Arguments: name, run seed, file list, top, options, simulator seed,
# mode. A random initial state run of a unit keeps its result in init<seed> rather than
# seed<seed>, because the mutant flow reads only the seed folders and a kill must come from the
# unit's own runs.
run_folder = $(BUILD)/test/$(1)/$(if $(filter init%,$(2)),$(2),seed$(2))
define run_test
	@folder=$(call run_folder,$(1),$(2)); mkdir -p $$folder; start=$$(date +%s); \
	if ! $(call sim_elab,$(3),$(4)) > $$folder/elab.log 2>&1; then \
	  echo BUILD > $$folder/result; \
	else \
	  status=0; \
	  timeout --kill-after=10 $(TEST_TIMEOUT) $(call sim_run,$(3),$(4),$(6),$(5),$(7)) > $$folder/sim.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then echo TIMEOUT; \
	  elif [ $$status -eq 0 ] && grep -q "TEST PASSED" $$folder/sim.log; then echo PASS; \
	  else echo FAIL; fi > $$folder/result; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $$folder/seconds
endef

run_name = $(word 1,$(subst /, ,$*))
run_seed = $(word 2,$(subst /, ,$*))
top_field = $(shell awk -v name=$(1) -v seed=$(2) '$$1 == name && $$4 == seed {print $$$(3); exit}' dv/top/tests.txt)
top_words = $(shell awk -v name=$(1) -v seed=$(2) '$$1 == name && $$4 == seed {$$1 = $$2 = $$3 = $$4 = ""; print; exit}' dv/top/tests.txt)
top_plusargs = $(filter-out random-init:%,$(call top_words,$(1),$(2)))
top_init = $(patsubst random-init:%,%,$(filter random-init:%,$(call top_words,$(1),$(2))))
unit_init_module = $(shell $(call seeds_lines,$(1)) | awk -v seed=$(2) '$$1 == seed && /random-init:/ {sub(/.*random-init:/, ""); print $$1; exit}')

# Simulator options for a random initial state of a module, or nothing. Arguments: seed, module.
init_options = $(if $(2),$(call sim_random_init,$(1),$(2)))

.PHONY: $(UNIT_RUNS) $(TOP_RUNS)

$(UNIT_RUNS): unit/%:
	$(call run_test,$(run_name),$(run_seed),dv/unit/$(run_name)/tb.f,tb_$(run_name),$(if $(filter init%,$(run_seed)),$(call init_options,$(patsubst init%,%,$(run_seed)),$(call unit_init_module,$(run_name),$(patsubst init%,%,$(run_seed))))),$(patsubst init%,%,$(run_seed)),$(call unit_mode,$(run_name)))

$(TOP_RUNS): top/%:
	$(call run_test,$(run_name),$(run_seed),$(call top_field,$(run_name),$(run_seed),2),$(call top_field,$(run_name),$(run_seed),3),$(call top_plusargs,$(run_name),$(run_seed)) $(call init_options,$(run_seed),$(call top_init,$(run_name),$(run_seed))),$(run_seed),$(call top_mode,$(run_name),$(run_seed)))

test:
	@[ -f dv/top/tests.txt ] || echo "dv/top/tests.txt absent, no top-level tests"
	@[ -n "$(strip $(TEST_RUNS))" ] || { echo "no tests found"; echo "0 passed, 1 failed"; exit 1; }
	@rm -rf $(addprefix $(BUILD)/test/,$(sort $(foreach run,$(TEST_RUNS),$(word 2,$(subst /, ,$(run))))))
	@$(MAKE) --no-print-directory -j $(JOBS) $(or $(TEST_ORDER),$(TEST_RUNS))
	@passed=0; failed=0; known=0; \
	for run in $(TEST_RUNS); do \
	  name=$$(echo $$run | cut -d/ -f2); seed=$$(echo $$run | cut -d/ -f3); \
	  case $$seed in init*) folder=$(BUILD)/test/$$name/$$seed ;; *) folder=$(BUILD)/test/$$name/seed$$seed ;; esac; \
	  result=$$(cat $$folder/result 2>/dev/null || echo FAIL); \
	  verdict=$$(awk -v name=$$name -v run=$$name/$$seed -v logfile=$$folder/sim.log -f scripts/known_failure.awk dv/known_failures.txt); \
	  if [ -n "$$verdict" ] && [ $$result = PASS ]; then \
	    echo "NOW PASSES  $$name seed $$seed: take it out of dv/known_failures.txt"; passed=$$((passed + 1)); \
	  elif [ -n "$$verdict" ] && [ $$result = FAIL ] && [ "$${verdict%% *}" = named ]; then \
	    echo "KNOWN FAIL  $$name seed $$seed ($${verdict#named })"; known=$$((known + 1)); \
	  elif [ -n "$$verdict" ]; then \
	    echo "$$(printf '%-11s' $$result) $$name seed $$seed, not its listed failure ($${verdict#* }), see $$folder"; failed=$$((failed + 1)); \
	  elif [ $$result = PASS ]; then \
	    echo "PASS        $$name seed $$seed"; passed=$$((passed + 1)); \
	  else \
	    echo "$$(printf '%-11s' $$result) $$name seed $$seed, see $$folder"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures not counted"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The synthesis tool reads each build and each hop-set sub-unit, and refuses latches, loops and
# bad drivers
elab: $(addprefix elab-,$(BUILDS)) elab-hopset

elab-hopset:
	@mkdir -p $(BUILD)/elab
	@for module in $(HOPSET_MODULES); do \
	  echo "elab $$module"; \
	  $(call elab_unit_command,$$module,$(HOPSET_LIST)) > $(BUILD)/elab/$$module.log 2>&1 || \
	    { cat $(BUILD)/elab/$$module.log; echo "elab $$module FAILED"; exit 1; }; \
	  echo "elab $$module clean"; \
	done

$(addprefix elab-,$(BUILDS)): elab-%: filelists
	@mkdir -p $(BUILD)/elab
	@echo "elab $* build"
	@$(call elab_command,rtl/build_$*.f) > $(BUILD)/elab/$*.log 2>&1 || \
	  { cat $(BUILD)/elab/$*.log; echo "elab $* build FAILED"; exit 1; }
	@echo "elab $* build clean"

# Mutants of the units listed in dv/mutants/units.txt, each run on its own copy of the tree
mutants:
	python3 scripts/run_mutants.py --jobs $(JOBS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# Float model of decision-directed channel tracking: the results table of its specification
# section, which fails when a target is missed. FLOAT_ARGS=--quick takes a quarter of the draws.
float-ddt:
	@mkdir -p $(BUILD)/float_ddt
	python3 dv/model/float/blx_float_ddt.py --out $(BUILD)/float_ddt/results.txt $(FLOAT_ARGS)

# Float calculation of the bin test against a tone on one data bin, the tone figures of the
# equalizer section's defaults
float-erase:
	python3 scripts/erase_tone_stats.py $(FLOAT_ARGS)

clean:
	rm -rf $(BUILD)

# Coverage reads the test lists above
include cov/coverage.mk
