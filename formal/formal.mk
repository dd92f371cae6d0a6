# ============================================================================
# formal.mk : property proofs and the simulation runs of their assertions
# ============================================================================

BUILD       ?= build
SBY         ?= sby
FORMAL_JOBS ?= $(shell nproc)
FORMAL_DIR  := $(BUILD)/formal
FORMAL_SBY  := $(sort $(wildcard formal/*/*_props.sby))
FORMAL_TB   := $(sort $(wildcard formal/*/*_props_tb.f))
FORMAL_SEEDS ?= 1 2

# The longest proofs start first. The two longest are a chain as long as the top bench's
# build and runs, so only they keep the priority of make formal, and the rest yield to
# other steps by FORMAL_NICE.
FORMAL_FIRST ?= tsp_page_filter:m38_equal tsp_hot_tracker:m73_equal tsp_page_filter:fence_bmc \
                tsp_slice_egress:order_d6 tsp_slice_egress:order_d4 tsp_page_filter:rename_ack \
                tsp_snoop_eng:acks_e8 tsp_slice_egress:progress_slice tsp_slice_egress:credit_slice \
                tsp_slice_egress:progress_d4
FORMAL_LONG  ?= 2
FORMAL_NICE  ?= 5

ifndef team_sim_cmd
include tools/tools.mk
endif

# simulator command with the file list, top and design module left open
FORMAL_SIM_CMD = $(call team_sim_cmd,@FILES@,@TOP@,@DESIGN@)

.PHONY: formal formal-proofs formal-sva

# ============================================================================
# Reduced packages
# ============================================================================

# The slot counts of the MSHRs, the writeback buffer and the replay queue are
# package constants, so the proofs read copies with four of each.
FORMAL_PKG := $(FORMAL_DIR)/pkg/tsp_pkg.sv $(FORMAL_DIR)/pkg/tsp_slice_pkg.sv

$(FORMAL_DIR)/pkg/tsp_pkg.sv: rtl/pkg/tsp_pkg.sv
	@mkdir -p $(@D)
	sed -E -e 's/^( *localparam int unsigned NUM_MSHR *= *)[0-9]+;/\14;/' \
	  -e 's/^( *localparam int unsigned NUM_WBB *= *)[0-9]+;/\14;/' $< > $@.tmp
	@grep -Eq '^ *localparam int unsigned NUM_MSHR *= *4;' $@.tmp
	@grep -Eq '^ *localparam int unsigned NUM_WBB *= *4;' $@.tmp
	@mv $@.tmp $@

$(FORMAL_DIR)/pkg/tsp_slice_pkg.sv: rtl/pkg/tsp_slice_pkg.sv
	@mkdir -p $(@D)
	sed -E 's/^( *localparam int unsigned NUM_REPLAY *= *)[0-9]+;/\14;/' $< > $@.tmp
	@grep -Eq '^ *localparam int unsigned NUM_REPLAY *= *4;' $@.tmp
	@mv $@.tmp $@

# ============================================================================
# Mutant copies
# ============================================================================

# A proof of a mutant's equivalence reads the product beside a copy with the
# row of dv/mutants/mutants.tsv applied and the module renamed.
FORMAL_MUTANTS := $(FORMAL_DIR)/mutants/tsp_page_filter_m38.sv \
                  $(FORMAL_DIR)/mutants/tsp_hot_tracker_m73.sv

$(FORMAL_DIR)/mutants/tsp_page_filter_m38.sv: rtl/slice/tsp_page_filter.sv dv/mutants/mutants.tsv \
    formal/mutant_copy.sh dv/mutants/apply.py
	formal/mutant_copy.sh M38 $@

$(FORMAL_DIR)/mutants/tsp_hot_tracker_m73.sv: rtl/slice/tsp_hot_tracker.sv dv/mutants/mutants.tsv \
    formal/mutant_copy.sh dv/mutants/apply.py
	formal/mutant_copy.sh M73 $@

# ============================================================================
# Proofs and simulation runs
# ============================================================================

# Every task of every .sby file is one proof. A proof that fails, errors,
# times out or ends undecided counts as failed.
formal-proofs: $(FORMAL_PKG) $(FORMAL_MUTANTS)
	@mkdir -p $(FORMAL_DIR)/results
	@rm -f $(FORMAL_DIR)/*.result $(FORMAL_DIR)/results/proofs.*
	@for sby in $(FORMAL_SBY); do \
	  tasks=$$($(SBY) --dumptasks $$sby) || tasks=missing-task-list; \
	  for task in $$tasks; do echo "$$sby $$task"; done; \
	done > $(FORMAL_DIR)/results/proofs.list
	@awk -v first="$(FORMAL_FIRST)" -v long=$(FORMAL_LONG) -v nice=$(FORMAL_NICE) \
	  'BEGIN { n = split(first, name, " "); for (i = 1; i <= n; i++) rank[name[i]] = i } \
	   { split($$1, path, "/"); key = path[2] ":" $$2; r = key in rank ? rank[key] : n + 1; \
	     print r, NR, $$0, (r <= long ? 0 : nice) }' \
	  $(FORMAL_DIR)/results/proofs.list \
	  | sort -k1,1n -k2,2n | cut -d' ' -f3- > $(FORMAL_DIR)/results/proofs.order
	@xargs -P $(FORMAL_JOBS) -L 1 sh -c \
	  'SBY=$(SBY) nice -n "$$2" formal/run_proof.sh "$$0" "$$1" $(FORMAL_DIR)/$$(basename "$$0" .sby)' \
	  < $(FORMAL_DIR)/results/proofs.order > /dev/null || true
	@while read -r sby task; do \
	  result=$(FORMAL_DIR)/$$(basename $$sby .sby)_$$task.result; \
	  if [ -s $$result ]; then cat $$result; \
	  else echo "FAIL $$(basename $$(dirname $$sby)) $$task: did not run"; fi; \
	done < $(FORMAL_DIR)/results/proofs.list | tee $(FORMAL_DIR)/results/proofs.lines

# Each wrapper's concurrent assertions run in the simulator under a random
# testbench that ends with its own passed and failed count.
formal-sva:
	@mkdir -p $(FORMAL_DIR)/results
	@rm -f $(FORMAL_DIR)/results/sva.lines
	@for list in $(FORMAL_TB); do \
	  top=$$(basename $$list .f); design=$$(basename $$(dirname $$list)); \
	  for seed in $(FORMAL_SEEDS); do \
	    log=$(FORMAL_DIR)/results/$$top.$$seed.log; \
	    cmd=$$(echo '$(FORMAL_SIM_CMD)' | sed -e "s|@FILES@|$$list|g; s|@TOP@|$$top|g" \
	      -e "s|@DESIGN@|$$design|g; s|@SEED@|$$seed|g; s|@TEST@|random|g"); \
	    start=$$(date +%s); \
	    timeout 600 bash -c "$$cmd" > $$log 2>&1; rc=$$?; \
	    seconds=$$(($$(date +%s) - start)); \
	    closing=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	    if [ $$rc -eq 0 ] && echo "$$closing" | grep -Eq '^[1-9][0-9]* passed, 0 failed'; then \
	      verdict=PASS; else verdict=FAIL; fi; \
	    echo "$$verdict $$design sva seed $$seed: $${closing:-no closing line} (simulation), $$seconds s"; \
	  done; \
	done | tee $(FORMAL_DIR)/results/sva.lines

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/results
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-proofs formal-sva \
	  > $(FORMAL_DIR).out 2>&1 || true
	@cat $(FORMAL_DIR)/results/proofs.lines $(FORMAL_DIR)/results/sva.lines 2> /dev/null
	@lines=$$(cat $(FORMAL_DIR)/results/proofs.lines $(FORMAL_DIR)/results/sva.lines 2> /dev/null); \
	proofs=$$(wc -l < $(FORMAL_DIR)/results/proofs.list 2> /dev/null || echo 0); \
	sims=$$(( $(words $(FORMAL_TB)) * $(words $(FORMAL_SEEDS)) )); \
	passed=$$(printf '%s\n' "$$lines" | grep -c '^PASS'); \
	failed=$$(( proofs + sims - passed )); \
	[ "$$proofs" -gt 0 ] || failed=$$((failed + 1)); \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]
