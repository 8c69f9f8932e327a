# Simulator commands. Arguments: file list, top module, seed, plusargs, and for sim_run the mode
# (in-place or nothing).
SIM_TOOLS := poppy
sim_elab = poppy sim --lint-only -f $(1) --top $(2)

# A run in place is a plain poppy sim. Every other run is a batch of one row, which keeps the
# row's file writes under the batch's own folder.
sim_run = $(if $(filter in-place,$(5))$(filter $(SIM_PLAIN_PLUSARGS),$(4)),$(sim_in_place),$(CURDIR)/tools/sim_row.sh $(1) $(2) $(3) $(4))
sim_in_place = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# The acquisition lines took more CPU time as batch rows than in poppy sim (top_acq_8db about 1.5
# times, top_acq_cfo_div about 1.3 times), so they stay in poppy sim.
SIM_PLAIN_PLUSARGS := +TEST=acq +TEST=acq_cfo

# Random initial state of every flop of one module. Arguments: seed, module.
sim_random_init = --two-state=random:$(1) --two-state-module $(2)
