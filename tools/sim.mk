# Simulator commands. Arguments: file list, top module, seed, plusargs, and for sim_run the mode
# (in-place or nothing).
SIM_TOOLS := poppy
sim_elab = poppy sim --lint-only -f $(1) --top $(2)

# A run in place is a plain poppy sim. Every other run is a batch of one row, which keeps the
# row's file writes under the batch's own folder.
sim_run = $(if $(filter in-place,$(5))$(filter $(SIM_PLAIN_PLUSARGS),$(4)),$(sim_in_place),$(sim_apart))
sim_in_place = poppy sim -f $(1) --top $(2) --seed $(3) $(4)
sim_apart = $(CURDIR)/tools/sim_row.sh $(1) $(2) $(3) $(4)

# The acq and acq_cfo lines took more CPU time as batch rows than in poppy sim, so they stay in
# poppy sim. top_acq_cfo_div took 1.12 times as much, and the row of top_acq_8db had already used
# 1.16 times as much when the batch's row limit stopped it at three quarters of its output.
SIM_PLAIN_PLUSARGS := +TEST=acq +TEST=acq_cfo

# Random initial state of every flop of one module. Arguments: seed, module.
sim_random_init = --two-state=random:$(1) --two-state-module $(2)
