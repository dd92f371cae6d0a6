# ============================================================================
# pnr.mk : laypnr layout of the layout slice under the stock flow
# ============================================================================

# PNR_TOP=tsp_data_array (after make synth-unit SYNTH_UNIT=tsp_data_array)
# lays out one unit with the same settings.
PNR_TOP      ?= tsp_slice
PNR_CONFIG   := syn/config.mk
PNR_REPORT   := syn/pnr_report.tcl
PNR_RESULTS_CHECK := syn/layout_results.py
PNR_NETLIST   = $(SYNTH_DIR)/$(PNR_TOP)/$(PNR_TOP).v
PNR_WORK     := $(abspath $(BUILD)/pnr)
PNR_RESULTS   = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_LOGS      = $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base
PNR_REPORTS   = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_CORES    ?= 3
PNR_EXE      := $(shell command -v $(TEAM_PNR))

# the stock flow with laypnr in place of openroad and the netlist of synthesis
# in place of its own; -o keeps make from running the flow's synthesis
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_TOP) \
  WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-report pnr-report-test pnr-clean

# Every run starts from an empty folder, because the flow's steps do not
# depend on the config or the hooks and would keep an older layout.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: the stock flow is not found"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "missing tool: $(TEAM_PNR)"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "$(PNR_NETLIST) is missing: run synthesis first"; exit 1; }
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
