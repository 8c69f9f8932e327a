# Line and branch coverage of the RTL with Verilator, over the unit and top-level tests

COV_BUILD ?= $(BUILD)/cov
# Wall-clock limit of one Verilator run. It was 1,200 s, which top_acq_8db reached under Verilator
# while the machine was loaded, so it is 2,400 s.
COV_TIMEOUT ?= 2400
COV_TIMES := cov/run_times.txt
# The reset tests force the synchronizer's flops from the testbench (MULTIDRIVEN), and the reset
# port checker and the pulse driver keep a picosecond time unit of their own (TIMESCALEMOD).
# make lint still holds the RTL to both warnings.
COV_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-lint \
  -Wno-style -Wno-SYMRSVDWORD -Wno-ZERODLY -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD --prefix Vtb -o Vtb

# The top-level models split their long functions and files, so that make can compile the pieces
# side by side in the job slots it shares with the runs. They are compiled at -O1, which took a
# quarter of the CPU time of Verilator's -Os and simulated as fast, and their run-once code at -O0.
# The unit models are not optimized, because their runs are short.
COV_SPLIT := --output-split 20000 --output-split-cfuncs 2000 --output-groups 24
COV_OPT_top := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_OPT_unit := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Verilator's randomize() asks an SMT solver, a process of its own beside each run, for every
# draw. Z3, Verilator's default, took three quarters of the CPU time of a random line. Yices
# ('yices-smt2 --incremental') answers the same queries in about a tenth of the time, but
# Verilator's draws through it leaned to non-negative values, so that no cold restart of the
# random lines landed before an apply point and three landing bins stayed empty. The runs
# therefore keep Z3.
COV_SOLVER ?= z3 --in

.PHONY: coverage
.PRECIOUS: $(COV_BUILD)/bin/top_%/Vtb.mk $(COV_BUILD)/bin/unit_%/Vtb.mk $(COV_BUILD)/bin/%/Vtb

# COV_TESTS="<name> ..." runs a few tests alone for a quick look, and such a partial run fails.
# Each unit runs on its first seed and every top-level line on its own, except the tests that
# cov/exclusions.txt leaves out. Without the raised error limit a run would stop at its first
# $error and leave no coverage.
ifneq ($(filter coverage,$(MAKECMDGOALS))$(COV_RULES),)
COV_LEFT_OUT := $(shell awk '$$1 == "test" {print $$2}' cov/exclusions.txt)
COV_TOP_TESTS := $(filter $(or $(COV_TESTS),%),$(filter-out $(COV_LEFT_OUT),$(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' dv/top/tests.txt)))
COV_UNIT_TESTS := $(filter $(or $(COV_TESTS),%),$(filter-out $(COV_LEFT_OUT),$(UNIT_TESTS)))
# Runs start longest first by their Verilator run times in cov/run_times.txt, and a run missing
# from it starts first, because its length is not known. Without that table they follow make
# test's order from scripts/run_times.txt, although a line's time under Verilator is not in
# proportion to its time in the simulator.
ifneq ($(wildcard $(COV_TIMES)),)
COV_ORDER := $(shell printf '%s\n' $(COV_TOP_TESTS) $(COV_UNIT_TESTS) | awk -v table=$(COV_TIMES) \
  'FILENAME == table { if (!/^\#/) seconds[$$1] = $$2; next } { print ($$1 in seconds ? seconds[$$1] : 1e9), FNR, $$1 }' \
  $(COV_TIMES) - | sort -k1,1gr -k2,2n | cut -d' ' -f3)
else
cov_unique = $(if $(1),$(firstword $(1)) $(call cov_unique,$(filter-out $(firstword $(1)),$(1))))
COV_ORDER := $(call cov_unique,$(foreach run,$(TEST_ORDER),$(word 2,$(subst /, ,$(run)))))
endif
COV_EXITS := $(foreach test,$(filter $(COV_TOP_TESTS) $(COV_UNIT_TESTS),$(COV_ORDER)) \
  $(filter-out $(COV_ORDER),$(COV_TOP_TESTS) $(COV_UNIT_TESTS)),$(COV_BUILD)/run/$(test)/exit)
cov_field = $(shell awk -v name=$(1) '$$1 == name {print $$$(2); exit}' dv/top/tests.txt)
COV_TOP_MODELS := $(sort $(foreach test,$(COV_TOP_TESTS),$(COV_BUILD)/bin/top_$(basename $(notdir $(call cov_field,$(test),2)))/Vtb))

define cov_top_run
$(COV_BUILD)/run/$(1)/exit: $(COV_BUILD)/bin/top_$(basename $(notdir $(call cov_field,$(1),2)))/Vtb
$(COV_BUILD)/run/$(1)/exit: COV_ARGS := +verilator+seed+$(call cov_field,$(1),4) $(filter-out random-init:%,$(call top_words,$(1),$(call cov_field,$(1),4)))
endef

define cov_unit_run
$(COV_BUILD)/run/$(1)/exit: $(COV_BUILD)/bin/unit_$(1)/Vtb
$(COV_BUILD)/run/$(1)/exit: COV_ARGS := +verilator+seed+$(firstword $(call unit_seeds,$(1)))
endef

$(foreach test,$(COV_TOP_TESTS),$(eval $(call cov_top_run,$(test))))
$(foreach test,$(COV_UNIT_TESTS),$(eval $(call cov_unit_run,$(test))))

# Every model's compile is a make of its own, which holds a job slot. The unit models wait for the
# top-level ones, so that these have the spare slots for their C++ files and start their long runs
# early.
$(foreach test,$(COV_UNIT_TESTS),$(COV_BUILD)/bin/unit_$(test)/Vtb): | $(COV_TOP_MODELS)
-include $(wildcard $(COV_BUILD)/bin/*/Vtb__ver.d)
endif

coverage:
	@for tool in verilator verilator_coverage $(firstword $(COV_SOLVER)); do \
	  command -v $$tool > /dev/null || { echo "coverage: $$tool missing"; exit 1; }; \
	done
	@rm -f $(COV_EXITS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) COV_RULES=1 $(COV_EXITS) || true
	python3 scripts/coverage.py --build $(COV_BUILD) $(if $(COV_TESTS),--partial) $(COV_TOP_TESTS) $(COV_UNIT_TESTS)

# The run-time table from the seconds files of the last full make coverage in this build folder
.PHONY: coverage-times
coverage-times:
	python3 scripts/coverage.py --build $(COV_BUILD) --times $(COV_TIMES)

$(COV_BUILD)/coverage.vlt: cov/exclusions.txt scripts/coverage.py
	@mkdir -p $(@D)
	python3 scripts/coverage.py --config $@

# A model is verilated again when its command or a source named in its dependency file changed.
# The objects of a model take about 200 MB, so they go once it links.
$(COV_BUILD)/bin/top_%/Vtb.mk: $(COV_BUILD)/coverage.vlt cov/coverage.mk
	@mkdir -p $(@D)
	$(COV_VERILATOR) $(COV_SPLIT) --Mdir $(@D) $(abspath $<) -f dv/top/$*.f --top-module tb_top > $(@D).log 2>&1
	@touch $@

$(COV_BUILD)/bin/unit_%/Vtb.mk: $(COV_BUILD)/coverage.vlt cov/coverage.mk
	@mkdir -p $(@D)
	$(COV_VERILATOR) --Mdir $(@D) $(abspath $<) -f dv/unit/$*/tb.f --top-module tb_$* > $(@D).log 2>&1
	@touch $@

$(COV_BUILD)/bin/%/Vtb: $(COV_BUILD)/bin/%/Vtb.mk
	@echo "coverage: build $(@D)"
	@rm -f $@
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk $(COV_OPT_$(firstword $(subst _, ,$*))) Vtb >> $(@D).log 2>&1 || \
	  { echo "coverage: build $(@D) FAILED, see $(@D).log"; rm -f $(@D)/*.o; exit 1; }
	@rm -f $(@D)/*.o $(@D)/*.gch $(@D)/*.a

$(COV_BUILD)/run/%/exit:
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@status=0; start=$$(date +%s); \
	VERILATOR_SOLVER='$(COV_SOLVER)' timeout --kill-after=10 $(COV_TIMEOUT) $< $(COV_ARGS) +verilator+error+limit+1000000 \
	  +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/sim.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	echo $$status > $@; echo "coverage: run $* exit $$status, $$(cat $(@D)/seconds) s"
