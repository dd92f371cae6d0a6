# ============================================================================
# tools.mk : commands of the team's simulator, synthesis and equivalence tools
# ============================================================================

TEAM_SIM      := poppy
TEAM_SYNTH    := gatesyn
TEAM_PNR      := laypnr
TEAM_EQUIV    := eqcheck

# team simulator: compile and run one test; @TEST@ and @SEED@ are filled per run
# $(1) file list, $(2) top, $(3) module that starts from random two-state values,
# $(4) name of the compile cache, one per bench so that benches can run side by side
team_sim_cmd = $(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/$(or $(4),shared) -f $(1) --top $(2) \
  --seed @SEED@ --two-state=random:@SEED@ --two-state-module $(3) +TEST=@TEST@

# elaboration check: no latch, loop, undriven or multiply driven net
# $(1) top, $(2) file list
team_elab = $(TEAM_SYNTH) lint --top $(1) --rules chip --no-latches --portable -f $(2)

.PHONY: tools-check
tools-check:
	@for t in $(TEAM_SIM) $(TEAM_SYNTH) $(TEAM_PNR) $(TEAM_EQUIV); do \
	  command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; \
	  $$t --version 2>&1 | head -n 1; \
	done
