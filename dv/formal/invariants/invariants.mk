# FORMAL PROOFS
# Register invariants on the formal build, one task of invariants.sby a proof.
# CI runs the tasks of FORMAL_CI_TASKS (make formal-ci), and make formal runs
# the others. A task that fails, times out or ends undecided fails its target.
FORMAL_DIR        := dv/formal/invariants
FORMAL_TASKS      := free_or_mapped_int free_or_mapped_fp_low free_or_mapped_fp_high \
  shared_counts_int shared_counts_fp alloc_unmapped drain_lists drain_buffer reach
FORMAL_CI_TASKS   ?= free_or_mapped_int free_or_mapped_fp_high alloc_unmapped reach drain_lists drain_buffer
FORMAL_REST_TASKS  = $(filter-out $(FORMAL_CI_TASKS),$(FORMAL_TASKS))
FORMAL_JOBS       ?= 3
FORMAL_OUT         = $(abspath $(OUT))/formal

.PHONY: formal formal-ci

# Proof run: output folder, tasks
define formal_run
	@rm -rf $(1) && mkdir -p $(1)
	-start=$$(date +%s); cd $(FORMAL_DIR) && sby -f -j $(FORMAL_JOBS) --prefix $(1)/invariants invariants.sby $(2) \
	  > $(1)/sby.log 2>&1; echo "$$(( $$(date +%s) - start )) s on $(FORMAL_JOBS) jobs" > $(1)/wall.txt
	@status=0; for task in $(2); do \
	  result=$$(awk 'NR == 1 { print $$1 }' $(1)/invariants_$$task/status 2>/dev/null); \
	  time=$$(sed -n 's/.*engine_0: ## *\([0-9:]*\) *Status: .*/\1/p' $(1)/invariants_$$task/logfile.txt 2>/dev/null | tail -n 1); \
	  echo "formal $$task: $${result:-NOT RUN} $${time:+(solver $$time)}"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	echo "formal run: $$(cat $(1)/wall.txt)"; \
	test $$status = 0 || { grep -h "summary\|DONE\|ERROR" $(1)/sby.log | tail -20; exit 1; }
	@grep -h "Reached cover statement" $(1)/invariants_reach/logfile.txt 2>/dev/null \
	  | sed 's/.*step \([0-9]*\) at .*: \(c_[a-z_]*\).*/  cover \2 at step \1/' || true
endef

formal: | tool-sby tool-yosys tool-yosys-smtbmc tool-bitwuzla
	$(call formal_run,$(FORMAL_OUT),$(FORMAL_REST_TASKS))

formal-ci: | tool-sby tool-yosys tool-yosys-smtbmc tool-bitwuzla
	$(call formal_run,$(FORMAL_OUT)-ci,$(FORMAL_CI_TASKS))
