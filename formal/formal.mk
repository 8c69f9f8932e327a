# Formal proofs, one line per task of every formal/*/*.sby and a count at the end

FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_JOBS ?= $(or $(JOBS),2)
FORMAL_TIMEOUT ?= 1800
FORMAL_ALL_SBY = $(sort $(wildcard formal/*/*.sby))
FORMAL_SBY = $(if $(FORMAL),$(foreach folder,$(FORMAL),$(filter formal/$(folder)/%,$(FORMAL_ALL_SBY))),$(FORMAL_ALL_SBY))

.PHONY: formal formal-faults

# A proof is named <folder>/<job>/<task>, with the task "-" for a job that has none.
# FORMAL=<folder> runs the proofs of one folder alone.
formal:
	@command -v sby > /dev/null || { echo "missing tool: sby"; echo "0 passed, 1 failed"; exit 1; }
	@[ -n "$(strip $(FORMAL_SBY))" ] || { echo "no formal/*/*.sby found"; echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@proofs=""; \
	for sby in $(FORMAL_SBY); do \
	  folder=$$(basename $$(dirname $$sby)); job=$$(basename $$sby .sby); \
	  tasks=$$(cd $$(dirname $$sby) && sby --dumptasks $$job.sby) || tasks=ERROR; \
	  for task in $${tasks:--}; do proofs="$$proofs formal-proof/$$folder/$$job/$$task"; done; \
	done; \
	rm -rf $(addprefix $(FORMAL_BUILD)/,$(notdir $(patsubst %/,%,$(dir $(FORMAL_SBY))))); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) $$proofs || true; \
	passed=0; failed=0; \
	for proof in $$proofs; do \
	  name=$${proof#formal-proof/}; \
	  line=$$(cat $(FORMAL_BUILD)/$$name.result 2> /dev/null || echo "ERROR no result"); \
	  echo "$$line" | awk -v name="$$name" '{ printf "%-8s %-36s %s\n", $$1, name, substr($$0, length($$1) + 2) }'; \
	  case "$$line" in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One proof in its own work folder. It leaves PASS, FAIL, UNKNOWN, ERROR or TIMEOUT in its result
# file with the proof kind and depth, and never fails make itself, so the summary sees every proof.
formal-proof/%:
	@name=$*; folder=$${name%%/*}; rest=$${name#*/}; job=$${rest%%/*}; task=$${rest#*/}; \
	[ "$$task" = "-" ] && task=""; \
	work=$(abspath $(FORMAL_BUILD))/$$folder/$$job$${task:+_$$task}; \
	result=$(abspath $(FORMAL_BUILD))/$$name.result; \
	mkdir -p $$(dirname $$result) $$(dirname $$work); \
	if [ "$$task" = "ERROR" ]; then echo "ERROR the task list could not be read" > $$result; exit 0; fi; \
	cd formal/$$folder; \
	config=$$(sby --dumpcfg $$job.sby $$task 2> /dev/null || true); \
	mode=$$(echo "$$config" | awk '$$1 == "mode" { print $$2; exit }'); \
	depth=$$(echo "$$config" | awk '$$1 == "depth" { print $$2; exit }'); \
	engine=$$(echo "$$config" | awk '/^\[engines\]/ { getline; print; exit }'); \
	case "$$mode $$engine" in \
	  "prove abc"*) kind="unbounded, $$engine" ;; \
	  prove*) kind="k-induction depth $${depth:-20}, $$engine" ;; \
	  *) kind="$$mode depth $${depth:-20}, $$engine" ;; \
	esac; \
	start=$$(date +%s); status=0; \
	timeout --foreground --kill-after=10 $(FORMAL_TIMEOUT) sby -f -d $$work $$job.sby $$task > $$work.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then verdict=TIMEOUT; \
	else verdict=$$(awk '{ print $$1; exit }' $$work/status 2> /dev/null || true); fi; \
	echo "$${verdict:-ERROR} $$kind, $$seconds s" > $$result

# Each proof against copies of the RTL with one deliberate test bug each (scripts/formal_faults.py).
# A bug that the proof does not catch fails the target.
formal-faults:
	@python3 scripts/formal_faults.py --build $(or $(BUILD),build)

# Equivalence proofs of the mutants listed in dv/mutants/proofs.tsv, one folder each under
# formal/mutants/. MUTANT_PROOF=<id>[,<id>] runs some of them. Not part of make formal or CI.
MUTANT_PROOF_IDS = $(if $(MUTANT_PROOF),$(subst $(comma), ,$(MUTANT_PROOF)),$(shell awk -F'\t' '!/^#/ && NF { print $$1 }' dv/mutants/proofs.tsv))
comma := ,

.PHONY: mutant-proofs

mutant-proofs:
	@command -v sby > /dev/null && command -v yosys > /dev/null || { echo "missing tool: sby or yosys"; echo "0 passed, 1 failed"; exit 1; }
	@[ -n "$(strip $(MUTANT_PROOF_IDS))" ] || { echo "no proofs listed in dv/mutants/proofs.tsv"; echo "0 passed, 1 failed"; exit 1; }
	@python3 scripts/mutant_proof.py --build $(or $(BUILD),build)/mutant_proofs $(MUTANT_PROOF_IDS)
