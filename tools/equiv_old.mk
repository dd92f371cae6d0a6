# ============================================================================
# equiv_old.mk : eqcheck proof of a unit against its RTL of an older revision
# ============================================================================

# The netlist of make synth-unit SYNTH_UNIT=$(EQUIV_TOP) is proved against the
# RTL of EQUIV_OLD_REV. The defaults are the I/O paths before the address
# acceptance moved into tsp_io_accept.
EQUIV_OLD_REV  ?= 3eb47df^
EQUIV_OLD_DIR   = $(BUILD)/eq-old/$(EQUIV_TOP)

# Instances that the change put between the unit and its registers. Their
# names are cut from a copy of the netlist and of its stages, so that each
# register has the name it had in the old RTL and pairs with it by name.
EQUIV_OLD_NEST ?= u_accept

equiv_old_names = sed $(foreach n,$(EQUIV_OLD_NEST),-e 's/\b$(n)\.//g')

.PHONY: equiv-old

equiv-old:
	@test -f $(SYNTH_DIR)/$(EQUIV_TOP)/$(EQUIV_TOP).v || { echo "$(SYNTH_DIR)/$(EQUIV_TOP)/$(EQUIV_TOP).v is missing: run make synth-unit SYNTH_UNIT=$(EQUIV_TOP) first"; exit 1; }
	rm -rf $(EQUIV_OLD_DIR)
	mkdir -p $(EQUIV_OLD_DIR)
	git archive $(EQUIV_OLD_REV) rtl | tar -x -C $(EQUIV_OLD_DIR)
	sed -i 's#\(^\|[+ ]\)rtl/#\1$(EQUIV_OLD_DIR)/rtl/#g' $(EQUIV_OLD_DIR)/rtl/*.f
	$(equiv_old_names) $(SYNTH_DIR)/$(EQUIV_TOP)/$(EQUIV_TOP).v > $(EQUIV_OLD_DIR)/net.v
	cp -r $(SYNTH_DIR)/$(EQUIV_TOP)/stages $(EQUIV_OLD_DIR)/stages
	$(equiv_old_names) -i $(EQUIV_OLD_DIR)/stages/*
	$(MAKE) --no-print-directory equiv EQUIV_TOP=$(EQUIV_TOP) EQUIV_DIR=$(EQUIV_OLD_DIR)/eq \
	  EQUIV_NETLIST=$(EQUIV_OLD_DIR)/net.v EQUIV_STAGES=$(EQUIV_OLD_DIR)/stages \
	  EQUIV_FILES=$(EQUIV_OLD_DIR)/$(call unit_files,$(EQUIV_TOP))
