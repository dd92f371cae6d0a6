# ============================================================================
# synth.mk : gatesyn synthesis of the LLC and one slice
# ============================================================================

SYNTH_DIR     := $(BUILD)/synth
SYNTH_SDC     := syn/constraints.sdc
SYNTH_SCRIPT  := tools/synth.tcl
# The netlist does not depend on the thread count; the seed is fixed so that
# every run of one text gives the same cells.
SYNTH_THREADS ?= $(JOBS)
SYNTH_SEED    ?= 0

# the layout flow's limit on an array built from flops (SYNTH_MEMORY_MAX_BITS)
SYNTH_MEMORY_MAX_BITS ?= 4096

# ASAP7 slow corner, regular threshold voltage
ASAP7_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS     = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS   = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
                 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(foreach m,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)

# the platform's own list of cells that are not used
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(1) top, $(2) file list, $(3) defines, $(4) build folder, $(5) modules built once,
# $(6) netlist for layout, if any, $(7) folder of inner stages for the equivalence check, if any
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: the ASAP7 platform is not found"; exit 1; }
	@mkdir -p $(4)
	$(TEAM_SYNTH) --run-record $(4)/run.json $(SYNTH_SCRIPT) \
	  -top $(1) -f $(2) -out $(4) -sdc $(SYNTH_SDC) -threads $(SYNTH_THREADS) -seed $(SYNTH_SEED) \
	  -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) \
	  $(if $(6),-netlist $(6)) $(if $(7),-stages $(7)) -reset rst_ni \
	  $(foreach k,$(5),-keep $(k)) \
	  $(foreach d,SYNTHESIS $(3),-define $(d)) \
	  $(foreach l,$(SYNTH_LIBS),-lib $(l)) \
	  $(foreach l,$(SYNTH_MACRO_LIBS),-macro_lib $(l)) \
	  $(foreach c,$(SYNTH_DONT_USE),-dont_use '$(c)') \
	  > $(4)/synth.log 2>&1; status=$$?; \
	grep -E '^synth.tcl:|FLOW-04[0-2]|ERROR' $(4)/synth.log; \
	grep -q '^synth.tcl:' $(4)/synth.log || tail -n 30 $(4)/synth.log; \
	exit $$status
endef

.PHONY: synth synth-slice synth-unit

# SYNTH_NETLIST=1 also writes the top netlist, for the gate-level test
SYNTH_NETLIST ?=
SYNTH_TOP_NETLIST := $(SYNTH_DIR)/tsp_llc_top/tsp_llc_top.v

synth:
	$(call synth_run,tsp_llc_top,rtl/tsp_llc.f,TSP_ASAP7_MACROS,$(SYNTH_DIR)/tsp_llc_top,tsp_slice,$(if $(SYNTH_NETLIST),$(SYNTH_TOP_NETLIST)))

synth-slice:
	$(call synth_run,tsp_slice,rtl/tsp_slice.f,TSP_LAYOUT_SLICE TSP_ASAP7_MACROS,$(SYNTH_DIR)/tsp_slice,,$(SYNTH_DIR)/tsp_slice/tsp_slice.v,$(SYNTH_DIR)/tsp_slice/stages)

# one unit of the layout slice, or of the top level outside the slices, for
# layout and proof unit by unit; a unit of rtl/top is built at full size
SYNTH_UNIT ?= tsp_data_array

unit_files   = $(if $(wildcard rtl/top/$(1).sv),rtl/tsp_llc.f,rtl/tsp_slice.f)
unit_defines = $(if $(wildcard rtl/top/$(1).sv),,TSP_LAYOUT_SLICE) TSP_ASAP7_MACROS

synth-unit:
	$(call synth_run,$(SYNTH_UNIT),$(call unit_files,$(SYNTH_UNIT)),$(call unit_defines,$(SYNTH_UNIT)),$(SYNTH_DIR)/$(SYNTH_UNIT),,$(SYNTH_DIR)/$(SYNTH_UNIT)/$(SYNTH_UNIT).v,$(SYNTH_DIR)/$(SYNTH_UNIT)/stages)
