# ============================================================================
# pnr.mk : laypnr layout of every unit under the stock flow
# ============================================================================

# Units laid out by make pnr: the blocks of the top at full size, then those of
# the layout slice. The I/O bridge and the control block take longest, so they
# go first, and the slice's units follow from the longest run down.
PNR_SLICE_UNITS := tsp_slice_egress tsp_tag_array tsp_page_filter tsp_data_array \
                   tsp_hot_tracker tsp_mshr tsp_color_mon tsp_slice_ingress tsp_slice_pipe_tag \
                   tsp_wbb tsp_slice_arb tsp_snoop_eng tsp_replay_q tsp_slice_pipe_data \
                   tsp_slice_io_rsp tsp_slice_link tsp_fault_merge
PNR_TOP_UNITS   := tsp_io_bridge tsp_ctrl tsp_mig_engine tsp_tt tsp_mem_master tsp_rst_sync
PNR_ALL_UNITS   := $(PNR_TOP_UNITS) $(PNR_SLICE_UNITS)
PNR_UNITS       ?= $(PNR_ALL_UNITS)

# units side by side, and the cores of each
PNR_JOBS     ?= 2
PNR_CORES    ?= $(shell n=$$(( $(JOBS) / $(PNR_JOBS) )); echo $$(( n > 0 ? n : 1 )))

# make pnr-unit PNR_TOP=<unit> lays out one unit after make synth-unit
PNR_TOP      ?=
PNR_CONFIG   := syn/config.mk
PNR_REPORT   := syn/pnr_report.tcl
PNR_RESULTS_CHECK := syn/layout_results.py
PNR_NETLIST   = $(SYNTH_DIR)/$(PNR_TOP)/$(PNR_TOP).v
PNR_WORK     := $(abspath $(BUILD)/pnr)
PNR_RESULTS   = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_LOGS      = $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base
PNR_REPORTS   = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_UNIT_DIR := $(PNR_WORK)/units
PNR_EXE      := $(shell command -v $(TEAM_PNR))

# the stock flow with laypnr in place of openroad and the netlist of synthesis
# in place of its own; -o keeps make from running the flow's synthesis. The
# flow makes some files beside others, so it runs one job at a time and stops
# at its first error, whatever make pnr runs under.
PNR_FLOW = $(MAKE) -j 1 -S --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_TOP) \
  WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-unit pnr-report pnr-report-test pnr-clean

# ============================================================================
# Every unit
# ============================================================================

# Each unit is synthesized afresh, laid out and proved equal to its RTL, with
# its messages in units/<unit>.log and its outcome in units/<unit>.status. A
# unit with no status, or with any step short of a pass, fails the run. A
# negative slack of the unit's own synthesis is reported, and the layout still
# goes on, because the slack of the routed layout is the one signed off.
pnr:
	@test -n "$(PNR_UNITS)" || { echo "PNR_UNITS is empty"; exit 1; }
	@test -z "$(filter-out $(PNR_ALL_UNITS),$(PNR_UNITS))" \
	  || { echo "not a unit of the layout: $(filter-out $(PNR_ALL_UNITS),$(PNR_UNITS))"; exit 1; }
	rm -rf $(PNR_UNIT_DIR)
	@mkdir -p $(PNR_UNIT_DIR)
	@echo "$(words $(PNR_UNITS)) units, $(PNR_JOBS) side by side with $(PNR_CORES) cores each"
	-$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-chain-,$(PNR_UNITS))
	@fail=0; echo; \
	echo "| Unit | Cells after synthesis | Cells after repair | Hold buffers | Setup slack | Hold slack | Unrouted | DRC | Die | Flow time |"; \
	echo "| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |"; \
	for unit in $(PNR_UNITS); do \
	  status=$(PNR_UNIT_DIR)/$$unit.status; \
	  if [ ! -f $$status ]; then echo "$$unit: no outcome, see $(PNR_UNIT_DIR)/$$unit.log"; fail=1; continue; fi; \
	  grep '^| ' $$status || echo "$$unit: no results row"; \
	done; echo; \
	for unit in $(PNR_UNITS); do \
	  status=$(PNR_UNIT_DIR)/$$unit.status; \
	  test -f $$status || continue; \
	  grep -v '^| ' $$status | tr '\n' ' '; echo; \
	  grep -qx 'outcome met' $$status || fail=1; \
	done; \
	if [ $$fail -ne 0 ]; then echo "make pnr: a unit misses, see $(PNR_UNIT_DIR)"; exit 1; fi; \
	echo "make pnr: all $(words $(PNR_UNITS)) units routed, DRC clean, timed and proved equal to their RTL"

# one unit: synthesis, layout and the equivalence proof of the routed netlist
pnr-chain-%:
	@echo "$*: started $$(date +%T)"
	@status=$(PNR_UNIT_DIR)/$*.status; log=$(PNR_UNIT_DIR)/$*.log; \
	rm -rf $(SYNTH_DIR)/$*; \
	$(MAKE) --no-print-directory synth-unit SYNTH_UNIT=$* SYNTH_THREADS=$(PNR_CORES) > $$log 2>&1; synth=$$?; \
	echo "unit $*" > $$status; \
	echo "synthesis_exit $$synth" >> $$status; \
	awk '$$1 == "wns" { print "synthesis_wns", $$2 }' $(SYNTH_DIR)/$*/summary.rpt >> $$status; \
	if [ ! -s $(SYNTH_DIR)/$*/$*.v ]; then echo "outcome no netlist" >> $$status; exit 1; fi; \
	$(MAKE) --no-print-directory pnr-unit PNR_TOP=$* PNR_CORES=$(PNR_CORES) >> $$log 2>&1; layout=$$?; \
	echo "layout_exit $$layout" >> $$status; \
	grep "^| $* |" $$log >> $$status; \
	$(MAKE) --no-print-directory equiv EQUIV_TOP=$* EQUIV_THREADS=$(PNR_CORES) >> $$log 2>&1; equiv=$$?; \
	echo "equiv_exit $$equiv" >> $$status; \
	if [ $$layout -eq 0 ] && [ $$equiv -eq 0 ]; then echo "outcome met" >> $$status; \
	else echo "outcome missed" >> $$status; fi; \
	echo "$*: $$(tail -n 1 $$status) $$(date +%T)"; \
	grep -qx 'outcome met' $$status

# ============================================================================
# One unit
# ============================================================================

# Every run starts from an empty folder, because the flow's steps do not
# depend on the config or the hooks and would keep an older layout.
pnr-unit:
	@test -n "$(PNR_TOP)" || { echo "PNR_TOP names no unit"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: the stock flow is not found"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "missing tool: $(TEAM_PNR)"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "$(PNR_NETLIST) is missing: run make synth-unit SYNTH_UNIT=$(PNR_TOP) first"; exit 1; }
	rm -rf $(PNR_RESULTS) $(PNR_LOGS) $(PNR_REPORTS)
	@mkdir -p $(PNR_RESULTS) $(PNR_LOGS) $(PNR_REPORTS)
	cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp -p $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_LOGS)/flow.log 2>&1; status=$$?; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_REPORTS)/flow_time.rpt; \
	tail -n 20 $(PNR_LOGS)/flow.log; \
	test $$status -eq 0 || { echo "the layout flow failed, see $(PNR_LOGS)/flow.log"; exit 1; }
	$(MAKE) --no-print-directory pnr-report PNR_TOP=$(PNR_TOP)

# routing, DRC and the slack of each corner, read from the final layout; the
# flow's run target pipes the log, so the summary's presence and a log without
# an error tell success. The results check then reads every report of the
# layout and fails on a missing section, an unparsed line or a missed target.
pnr-report:
	@test -n "$(PNR_TOP)" || { echo "PNR_TOP names no unit"; exit 1; }
	rm -f $(PNR_REPORTS)/pnr_summary.rpt
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath $(PNR_REPORT)) RUN_LOG_NAME_STEM=pnr_report \
	  > $(PNR_LOGS)/pnr_report.log 2>&1
	@test -s $(PNR_REPORTS)/pnr_summary.rpt && ! grep -q '^\[ERROR\|^Error' $(PNR_LOGS)/pnr_report.log \
	  || { tail -n 20 $(PNR_LOGS)/pnr_report.log; \
	  echo "the layout report failed, see $(PNR_LOGS)/pnr_report.log"; exit 1; }
	@cat $(PNR_REPORTS)/pnr_summary.rpt $(PNR_REPORTS)/flow_time.rpt
	python3 $(PNR_RESULTS_CHECK) --top $(PNR_TOP) --synth $(SYNTH_DIR)/$(PNR_TOP)/summary.rpt \
	  --layout $(PNR_REPORTS)/pnr_summary.rpt --time $(PNR_REPORTS)/flow_time.rpt

# the results check on report cases with a missing section, an unparsed line
# and a missed target
pnr-report-test:
	python3 syn/layout_results_test.py

pnr-clean:
	rm -rf $(PNR_WORK)
