# FORMAL PROOFS
# Register invariants on the formal build, one task of invariants.sby a proof.
# A task that fails, times out or ends undecided fails the target.
FORMAL_DIR   := dv/formal/invariants
FORMAL_TASKS := free_or_mapped shared_counts alloc_unmapped drain_lists drain_buffer reach
FORMAL_JOBS  ?= 4
FORMAL_OUT    = $(abspath $(OUT))/formal

.PHONY: formal

formal: | tool-sby tool-yosys tool-yosys-smtbmc tool-bitwuzla
	@rm -rf $(FORMAL_OUT) && mkdir -p $(FORMAL_OUT)
	-cd $(FORMAL_DIR) && sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/invariants invariants.sby $(FORMAL_TASKS) \
	  > $(FORMAL_OUT)/sby.log 2>&1
	@status=0; for task in $(FORMAL_TASKS); do \
	  result=$$(head -n 1 $(FORMAL_OUT)/invariants_$$task/status 2>/dev/null || echo "NOT RUN"); \
	  echo "formal $$task: $$result"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	test $$status = 0 || { grep -h "summary\|DONE\|ERROR" $(FORMAL_OUT)/sby.log | tail -20; exit 1; }
