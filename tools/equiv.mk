# ============================================================================
# equiv.mk : eqcheck proof of the layout slice netlist against its RTL
# ============================================================================

# The routed netlist of EQUIV_TOP by default; EQUIV_NETLIST=$(PNR_NETLIST)
# proves the netlist of synthesis instead.
EQUIV_TOP     ?= $(PNR_TOP)
EQUIV_NETLIST ?= $(PNR_WORK)/results/asap7/$(EQUIV_TOP)/base/6_final.v
EQUIV_DIR      = $(BUILD)/eq/$(EQUIV_TOP)
EQUIV_STAGES   = $(SYNTH_DIR)/$(EQUIV_TOP)/stages
EQUIV_DEFINES  = SYNTHESIS $(call unit_defines,$(EQUIV_TOP))
EQUIV_FILES    = $(call unit_files,$(EQUIV_TOP))
EQUIV_WALL_S  ?= 1800
EQUIV_THREADS ?= $(SYNTH_THREADS)

# Every x of the reference is free. EQUIV_X_DONT_CARE=1 lets it take any value
# where the findings of the reference name an x.
EQUIV_X_DONT_CARE ?= 0
define equiv_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(EQUIV_TOP)'
verilog_design2_top: '$(EQUIV_TOP)'
liberty_files: [$(foreach l,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),'$(l)',)]
mode: replace
golden_x: @GOLDEN_X@
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $(EQUIV_THREADS)
budget_wall_s: $(EQUIV_WALL_S)
report_json: 'report.json'
log_file: 'eqcheck.log'
endef
export equiv_job

.PHONY: equiv

equiv:
	@test -n "$(EQUIV_TOP)" || { echo "EQUIV_TOP names no unit"; exit 1; }
	@test -f $(EQUIV_NETLIST) || { echo "$(EQUIV_NETLIST) is missing: run make pnr first"; exit 1; }
	@test -d $(EQUIV_STAGES) || { echo "$(EQUIV_STAGES) is missing: run synthesis first"; exit 1; }
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/in
	$(TEAM_SYNTH) ref --top $(EQUIV_TOP) $(foreach d,$(EQUIV_DEFINES),-D $(d)) -f $(EQUIV_FILES) \
	  $(foreach l,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),--lib $(l)) \
	  --findings $(EQUIV_DIR)/in/findings.txt -o $(EQUIV_DIR)/in/ref.v > $(EQUIV_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(EQUIV_DIR)/ref.log; exit 1; }
	cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v
	cp -r $(EQUIV_STAGES) $(EQUIV_DIR)/in/stages
	if [ "$(EQUIV_X_DONT_CARE)" != 0 ] && grep -q '^x ' $(EQUIV_DIR)/in/findings.txt; then golden_x=dont_care; else golden_x=free; fi; \
	echo "golden_x: $$golden_x"; \
	echo "$$equiv_job" | sed 's/,\]/]/; s/@GOLDEN_X@/'$$golden_x'/' > $(EQUIV_DIR)/job.yaml
	cd $(EQUIV_DIR) && $(TEAM_EQUIV) --config job.yaml > run.log 2>&1; status=$$?; \
	tail -n 15 run.log; echo "eqcheck exit $$status (0 is equivalent)"; exit $$status

include tools/equiv_old.mk
