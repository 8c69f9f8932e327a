# Simulator commands. Arguments: file list, top module, seed, plusargs.
SIM_TOOLS := poppy
sim_run = $(CURDIR)/tools/sim_row.sh $(1) $(2) $(3) $(4)
sim_elab = poppy sim --lint-only -f $(1) --top $(2)

# Random initial state of every flop of one module. Arguments: seed, module.
sim_random_init = --two-state=random:$(1) --two-state-module $(2)
