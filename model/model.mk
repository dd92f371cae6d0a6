# ============================================================================
# model.mk : Murphi protocol model checks
# ============================================================================

# Keep the including makefile's default goal.
MODEL_SAVED_GOAL := $(.DEFAULT_GOAL)

MODEL_SRC_DIR   := model
MODEL_BUILD_DIR := $(BUILD)/model
MODELS          := msg pipe

RUMUR           ?= rumur
MODEL_CC        ?= cc
MODEL_CFLAGS    := -O2 -mcx16
MODEL_TIMEOUT   := 300
MODEL_THREADS   ?= 1

MODEL_RUMUR_FLAGS := --deadlock-detection stuttering --pack-state off --colour off --threads $(MODEL_THREADS)

MODEL_BINS := $(addprefix $(MODEL_BUILD_DIR)/,$(MODELS))

.PHONY: model model-tools

model-tools:
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found" >&2; exit 1; }
	@command -v $(MODEL_CC) > /dev/null || { echo "model: $(MODEL_CC) not found" >&2; exit 1; }

$(MODEL_BUILD_DIR):
	mkdir -p $@

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

$(MODEL_BINS:=.c): $(MODEL_BUILD_DIR)/%.c: $(MODEL_SRC_DIR)/%.m $(MODEL_SRC_DIR)/model.mk | model-tools $(MODEL_BUILD_DIR)
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD_DIR)/%: $(MODEL_BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

# A model passes only when its verifier exits 0 within the time limit and
# reports no error.
model: model-tools $(MODEL_BINS)
	@status=0; \
	for m in $(MODELS); do \
	  log=$(MODEL_BUILD_DIR)/$$m.log; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD_DIR)/$$m > $$log 2>&1; rc=$$?; \
	  end=$$(date +%s); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states, ' $$log | tail -1 | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	    echo "model $$m: pass, $$states wall $$((end - start)) s"; \
	  else \
	    [ $$rc -eq 124 ] && echo "model $$m: time limit of $(MODEL_TIMEOUT) s reached"; \
	    grep -A 2 'error trace for the error' $$log | tail -1; \
	    echo "model $$m: FAIL (exit $$rc), see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Deliberate model bugs
# ----------------------------------------------------------------------------

# Each mutant is one sed edit applied to a copy of a model in the build
# folder. Every one must be caught, by an error trace or a deadlock.

# Only requests to B1 need a third MSHR, so the credit mutant turns them on.
MODEL_B1_ON := s/^  B1_REQUESTS   : false;/  B1_REQUESTS   : true; /

MODEL_EDIT_msg_release_early         := s/& forall c: core_t do slice\[SRC\]\.rename_rsp\[c\] end/\& true/
MODEL_EDIT_msg_fence_at_ingress      := s/  return i = 0;/  return true;/
MODEL_EDIT_msg_retiring_ends_early   := s/  & forall c: core_t do slice\[SRC\]\.fence\[c\] end/  \& true/
MODEL_EDIT_msg_complete_early        := s/  if !slice\[SRC\]\.retiring then/  if true then/
MODEL_EDIT_msg_releasing_holds       := s/  if slice\[s\]\.filter & src != IO/  if (slice[s].filter | slice[s].releasing) \& src != IO/
MODEL_EDIT_msg_io_held               := s/  if slice\[s\]\.filter & src != IO/  if slice[s].filter/
MODEL_EDIT_msg_io_ack_early          := s/  & forall l: line_t do forall t: slot_t do !(io\.req\[l\]\[t\]\.active & io\.req\[l\]\[t\]\.sent) end end/  \& true/
MODEL_EDIT_msg_tt_no_retry           := s/      if tt_moving then/      if false then/
MODEL_EDIT_msg_refill_not_renamed    := s/k\.lookup := LOOKUP_RENAMED;/k.lookup := LOOKUP_SENT;/
MODEL_EDIT_msg_no_drain              := s/  & forall l: line_t do !line_busy(SRC, l) end/  \& true/
MODEL_EDIT_msg_drain_ignores_wbb     := s/  & forall l: line_t do !line_busy(SRC, l) end/  \& forall l: line_t do !slice[SRC].mshr[l].active end/
MODEL_EDIT_msg_stale_writeback       := s/        if d\.owned & d\.owner = src then/        if true then/
MODEL_EDIT_msg_upgrade_ack_nonsharer := s/if m\.op = UPGRADE & d\.sharer\[src\] then/if m.op = UPGRADE then/
MODEL_EDIT_msg_snoop_misses_wbuf     := s/elsif r\.active & r\.op = WRITE_BACK then/elsif false then/
MODEL_EDIT_pipe_drain_without_replay := s/  & !exists i: 0\.\.REPLAY_DEPTH-1 do replay\[i\]\.valid & is_page(request\[replay\[i\]\.req\]\.line) end/  \& true/
MODEL_EDIT_pipe_fill_behind_replay   := s/    return !set_busy(set_of(mshr\[completion\.entry\[0\]\]\.line))/    return oldest_ready_replay() = REPLAY_DEPTH \& !set_busy(set_of(mshr[completion.entry[0]].line))/
MODEL_EDIT_pipe_no_mshr_credit       := s/  return free_mshrs() >= undecided + 1/  return true/;$(MODEL_B1_ON)
MODEL_EDIT_pipe_busy_ignores_pipe    := s/  return (pipe\[T1\]\.valid & pipe\[T1\]\.set = s)/  return false/
MODEL_EDIT_pipe_fence_at_ingress     := s/  push_fence();/  fence_counted := true;/
MODEL_EDIT_pipe_retiring_ends_early  := s/^  retiring & fence_counted$$/  retiring/
MODEL_EDIT_pipe_complete_early       := s/  if !retiring then/  if true then/
MODEL_EDIT_pipe_releasing_holds      := s/  return holding() & hold\.count/  return (holding() | releasing) \& hold.count/
MODEL_EDIT_pipe_read_misses_queue    := s/          row := q\.entry\[i\]\.row;/          row := tag_ram[s];/
MODEL_EDIT_pipe_release_skips_hold_write := s/^  & !hold_write\.valid$$/  \& true/
MODEL_EDIT_pipe_no_bypass            := s/              pipe\[st\]\.row := x\.row;/              pipe[st].row := pipe[st].row;/
MODEL_EDIT_pipe_no_tag_credit        := s/^  return tag_room(b)$$/  return true/

MODEL_MUTANTS    := $(patsubst MODEL_EDIT_%,%,$(filter MODEL_EDIT_%,$(.VARIABLES)))
MODEL_MUTANT_DIR := $(MODEL_BUILD_DIR)/mutants

.PHONY: model-mutants

$(MODEL_MUTANT_DIR):
	mkdir -p $@

$(MODEL_MUTANT_DIR)/%.m: $(MODEL_SRC_DIR)/model.mk $(addprefix $(MODEL_SRC_DIR)/,$(MODELS:=.m)) | $(MODEL_MUTANT_DIR)
	sed -e '$(MODEL_EDIT_$*)' $(MODEL_SRC_DIR)/$(firstword $(subst _, ,$*)).m > $@
	@! cmp -s $@ $(MODEL_SRC_DIR)/$(firstword $(subst _, ,$*)).m || { echo "mutant $*: edit did not apply" >&2; exit 1; }

$(MODEL_MUTANT_DIR)/%.c: $(MODEL_MUTANT_DIR)/%.m | model-tools
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_MUTANT_DIR)/%.bin: $(MODEL_MUTANT_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_MUTANT_DIR)/%.result: $(MODEL_MUTANT_DIR)/%.bin
	@timeout $(MODEL_TIMEOUT) $< > $(MODEL_MUTANT_DIR)/$*.log 2>&1; \
	if grep -q 'error trace for the error' $(MODEL_MUTANT_DIR)/$*.log; then \
	  grep -A 2 'error trace for the error' $(MODEL_MUTANT_DIR)/$*.log | tail -1 | sed 's/^[[:space:]]*/caught: /' > $@; \
	else \
	  echo "mutant $*: SURVIVED, see $(MODEL_MUTANT_DIR)/$*.log" >&2; exit 1; \
	fi

model-mutants: model-tools $(MODEL_MUTANTS:%=$(MODEL_MUTANT_DIR)/%.result)
	@for m in $(MODEL_MUTANTS); do echo "mutant $$m: $$(cat $(MODEL_MUTANT_DIR)/$$m.result)"; done

.DEFAULT_GOAL := $(MODEL_SAVED_GOAL)
