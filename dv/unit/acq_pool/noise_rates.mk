# Paired false-hit measurement of the pool bench on noise alone, run outside CI:
#   make -j 2 -f dv/unit/acq_pool/noise_rates.mk [RELEASE_TREE=<checkout of the release>]

# The bench's own limits fail at these counts, so a run counts as finished when it has printed
# its model comparison, and only the counts are read.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

include $(sort $(wildcard tools/*.mk))

BUILD := build
NOISE_SEED ?= 1000
NOISE_WARM ?= 100000
NOISE_COLD ?= 50000
NOISE_DIVERSITY ?= 25000
NOISE_RUN_SEED ?= 1
RELEASE_TREE ?=
NOISE_FOLDER := $(abspath $(BUILD)/noise_rates)

# Every window takes about 70 to 300 cycles, so the watchdog grows with the counts
NOISE_WATCHDOG := $(shell echo $$(( 2000000 + 400 * ($(NOISE_WARM) + $(NOISE_COLD) + 2 * $(NOISE_DIVERSITY)) )))
NOISE_ARGS := +NOISE_SEED=$(NOISE_SEED) +NOISE_WARM_SEARCHES=$(NOISE_WARM) \
  +NOISE_COLD_SEARCHES=$(NOISE_COLD) +NOISE_DIVERSITY_SEARCHES=$(NOISE_DIVERSITY) \
  +WATCHDOG=$(NOISE_WATCHDOG)
NOISE_TREES := this $(if $(RELEASE_TREE),release)

.PHONY: noise-rates $(addprefix noise-rates-,$(NOISE_TREES))
.DEFAULT_GOAL := noise-rates

# Both trees draw the same windows, which the printed checksums must show
noise-rates: $(addprefix noise-rates-,$(NOISE_TREES))
	@for tree in $(NOISE_TREES); do \
	  echo "$$tree:"; \
	  grep -E "false hits in|window checksum|FALSE HIT|reference model:" $(NOISE_FOLDER)/$$tree.log; \
	done
	@if [ -n "$(RELEASE_TREE)" ]; then \
	  diff <(grep "window checksum" $(NOISE_FOLDER)/this.log) \
	       <(grep "window checksum" $(NOISE_FOLDER)/release.log) > /dev/null || \
	    { echo "the two trees drew different windows"; exit 1; }; \
	fi

noise-rates-this:
	@mkdir -p $(NOISE_FOLDER)
	$(call sim_run,dv/unit/acq_pool/tb.f,tb_acq_pool,$(NOISE_RUN_SEED),$(NOISE_ARGS)) \
	  > $(NOISE_FOLDER)/this.log 2>&1 || true
	@grep -q "reference model: 0 of" $(NOISE_FOLDER)/this.log

noise-rates-release:
	@mkdir -p $(NOISE_FOLDER)
	cd $(RELEASE_TREE) && $(call sim_run,dv/unit/acq_pool/tb.f,tb_acq_pool,$(NOISE_RUN_SEED),$(NOISE_ARGS)) \
	  > $(NOISE_FOLDER)/release.log 2>&1 || true
	@grep -q "reference model: 0 of" $(NOISE_FOLDER)/release.log
