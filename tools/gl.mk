# ============================================================================
# gl.mk : poppy gate-level test of the layout slice netlist
# ============================================================================

# The netlist of synthesis by default; GL_NETLIST=$(PNR_RESULTS)/6_final.v
# runs the routed one.
GL_NETLIST ?= $(PNR_NETLIST)
GL_SEED    ?= 1
GL_DIR     := $(BUILD)/gl
GL_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_MACROS   = $(foreach m,$(SYNTH_MACROS),rtl/macros/$(m).sv)

.PHONY: gl-slice gl-slice-rtl

# four-state from power-up, cell models without their delays
gl-slice:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: the ASAP7 cell models are not found"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "$(GL_NETLIST) is missing: run make synth-slice first"; exit 1; }
	@mkdir -p $(GL_DIR)
	$(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/gl -nospecify --timescale 1ns/1ps \
	  -f dv/gl/tb_slice_gl.f $(GL_MACROS) $(GL_NETLIST) $(GL_CELLS) \
	  --top tb_slice_smoke --seed $(GL_SEED) > $(GL_DIR)/slice_gl.log 2>&1; status=$$?; \
	grep -E '^slice_smoke:|FAIL|ERROR|Error' $(GL_DIR)/slice_gl.log | head -n 20; \
	test $$status -eq 0 && grep -q '^slice_smoke: [0-9]* passed, 0 failed' $(GL_DIR)/slice_gl.log

# the same bench on the RTL, also four-state from power-up
gl-slice-rtl:
	@mkdir -p $(GL_DIR)
	$(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/gl-rtl -f dv/gl/tb_slice_gl_rtl.f \
	  --top tb_slice_smoke --seed $(GL_SEED) > $(GL_DIR)/slice_gl_rtl.log 2>&1; status=$$?; \
	grep -E '^slice_smoke:|FAIL|ERROR|Error' $(GL_DIR)/slice_gl_rtl.log | head -n 20; \
	test $$status -eq 0 && grep -q '^slice_smoke: [0-9]* passed, 0 failed' $(GL_DIR)/slice_gl_rtl.log
