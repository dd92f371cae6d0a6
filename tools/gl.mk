# ============================================================================
# gl.mk : poppy gate-level tests of synthesized netlists
# ============================================================================

# The netlist of synthesis of the layout slice by default; GL_NETLIST names
# another, such as a routed one.
GL_NETLIST     ?= $(SYNTH_DIR)/tsp_slice/tsp_slice.v
GL_TOP_NETLIST ?= $(SYNTH_TOP_NETLIST)
GL_SEED        ?= 1
GL_DIR         := $(BUILD)/gl
GL_CELLS        = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_MACROS       = $(foreach m,$(SYNTH_MACROS),rtl/macros/$(m).sv)

# The top netlist needs far more memory and time than a slice, so its run has
# a virtual memory limit (kB), a wall-clock limit (s) and a print every
# GL_TOP_PROGRESS cycles.
GL_TOP_MEMORY   ?= 12582912
GL_TOP_TIME     ?= 7200
GL_TOP_PROGRESS ?= 200

# The top netlist fits that limit only with one thread and with dff.v, the
# platform's plain model of the flops without reset, in place of the library's
# UDP model, which is left out of a copy of the SEQ file. The clock of every
# flop is known, so the two models give the same values.
GL_TOP_THREADS  ?= 1
GL_SEQ_CELLS     = $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
GL_TOP_CELLS     = $(filter-out $(GL_SEQ_CELLS),$(GL_CELLS)) $(GL_DIR)/seq_without_dffhqn.v \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/dff.v

# four-state from power-up, cell models without their delays
gl_sim = $(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/$(1) -nospecify --timescale 1ns/1ps

gl_cell_check = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: the ASAP7 cell models are not found"; exit 1; }

# $(1) log, $(2) bench name in the closing line, if any
gl_verdict = grep -E '^$(if $(2),$(2): )[0-9]+ passed|FAIL|ERROR|Error|watchdog' $(1) | head -n 20; \
	test $$status -eq 0 && grep -q '^$(if $(2),$(2): )[0-9]* passed, 0 failed' $(1)

.PHONY: gl-slice gl-slice-rtl gl-top gl-top-rtl

gl-slice:
	$(gl_cell_check)
	@test -f $(GL_NETLIST) || { echo "$(GL_NETLIST) is missing: run make synth-slice first"; exit 1; }
	@mkdir -p $(GL_DIR)
	$(call gl_sim,gl) -f dv/gl/tb_slice_gl.f $(GL_MACROS) $(GL_NETLIST) $(GL_CELLS) \
	  --top tb_slice_smoke --seed $(GL_SEED) > $(GL_DIR)/slice_gl.log 2>&1; status=$$?; \
	$(call gl_verdict,$(GL_DIR)/slice_gl.log,slice_smoke)

# the same bench on the RTL, also four-state from power-up
gl-slice-rtl:
	@mkdir -p $(GL_DIR)
	$(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/gl-rtl -f dv/gl/tb_slice_gl_rtl.f \
	  --top tb_slice_smoke --seed $(GL_SEED) > $(GL_DIR)/slice_gl_rtl.log 2>&1; status=$$?; \
	$(call gl_verdict,$(GL_DIR)/slice_gl_rtl.log,slice_smoke)

# top smoke bench on the netlist of make synth SYNTH_NETLIST=1
gl-top:
	$(gl_cell_check)
	@test -f $(GL_TOP_NETLIST) || { echo "$(GL_TOP_NETLIST) is missing: run make synth SYNTH_NETLIST=1 first"; exit 1; }
	@mkdir -p $(GL_DIR)
	awk '/^module DFFHQNx[123]_ASAP7_75t_R /{skip = 1} !skip {print} /^endmodule/ {skip = 0}' \
	  $(GL_SEQ_CELLS) > $(GL_DIR)/seq_without_dffhqn.v
	ulimit -v $(GL_TOP_MEMORY); \
	timeout $(GL_TOP_TIME) $(call gl_sim,gl-top) --threads $(GL_TOP_THREADS) --build-threads $(GL_TOP_THREADS) \
	  -f dv/gl/tb_top_gl.f $(GL_MACROS) $(GL_TOP_NETLIST) $(GL_TOP_CELLS) \
	  --top tb_llc_top_smoke --seed $(GL_SEED) +PROGRESS=$(GL_TOP_PROGRESS) > $(GL_DIR)/top_gl.log 2>&1; status=$$?; \
	test $$status -ne 124 || echo "gl-top: stopped after $(GL_TOP_TIME) s"; \
	$(call gl_verdict,$(GL_DIR)/top_gl.log)

gl-top-rtl:
	@mkdir -p $(GL_DIR)
	$(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/gl-top-rtl -f dv/gl/tb_top_gl_rtl.f \
	  --top tb_llc_top_smoke --seed $(GL_SEED) +PROGRESS=$(GL_TOP_PROGRESS) > $(GL_DIR)/top_gl_rtl.log 2>&1; status=$$?; \
	$(call gl_verdict,$(GL_DIR)/top_gl_rtl.log)

# ============================================================================
# Unit benches on the netlists of make synth-unit
# ============================================================================

# bench top and test list of each unit; the file lists are dv/gl/TOP_gl.f and TOP_gl_rtl.f
GL_BENCH_tsp_mig_engine := tb_mig_engine dv/unit/mig_engine/tb_mig_engine.list
GL_BENCH_tsp_tt         := tb_tt dv/unit/default.list
GL_LIST_JOBS            ?= 1

# registers a bench reads by flop name (REGISTER:WIDTH:SIGNAL), in TOP_taps.svh
GL_TAPS_tsp_tt          := r_valid_q:1:issued_valid r_op_q:66:issued_bits

gl_bench = $(word 1,$(GL_BENCH_$(1)))
gl_list  = $(word 2,$(GL_BENCH_$(1)))

# make gl-unit-tsp_tt runs the netlist, make gl-rtl-unit-tsp_tt the RTL, both four-state
gl-unit-%:
	$(gl_cell_check)
	@test -n "$(GL_BENCH_$*)" || { echo "no gate-level bench for $*"; exit 1; }
	@test -f $(SYNTH_DIR)/$*/$*.v || { echo "$(SYNTH_DIR)/$*/$*.v is missing: run make synth-unit SYNTH_UNIT=$* first"; exit 1; }
	@mkdir -p $(GL_DIR)/unit-$*
	$(if $(GL_TAPS_$*),python3 dv/gl/flop_taps.py $(SYNTH_DIR)/$*/$*.v \
	  $(GL_DIR)/unit-$*/$(call gl_bench,$*)_taps.svh u_dut $(GL_TAPS_$*))
	LIST_JOBS=$(GL_LIST_JOBS) dv/run_tests.sh $(call gl_list,$*) $(GL_DIR)/unit-$* \
	  "$(call gl_sim,gl-$*-@SLOT@) $(if $(GL_TAPS_$*),+define+TSP_NETLIST_TAPS +incdir+$(GL_DIR)/unit-$*) \
	  -f dv/gl/$(call gl_bench,$*)_gl.f $(GL_MACROS) $(SYNTH_DIR)/$*/$*.v $(GL_CELLS) \
	  --top $(call gl_bench,$*) --seed @SEED@ +TEST=@TEST@"

gl-rtl-unit-%:
	@test -n "$(GL_BENCH_$*)" || { echo "no gate-level bench for $*"; exit 1; }
	LIST_JOBS=$(GL_LIST_JOBS) dv/run_tests.sh $(call gl_list,$*) $(GL_DIR)/rtl-unit-$* \
	  "$(TEAM_SIM) sim --cache $(BUILD)/team-sim-cache/gl-rtl-$*-@SLOT@ -f dv/gl/$(call gl_bench,$*)_gl_rtl.f \
	  --top $(call gl_bench,$*) --seed @SEED@ +TEST=@TEST@"
