# ============================================================================
# macros.mk : ASAP7 macros of the design, for layout
# ============================================================================

# The RAM wrappers map arrays over 4,096 bits onto these macros: the one-port
# fakeram for the tag, data and translation-table arrays, and the one-read
# one-write register files for the fill, writeback and replay buffers.
LLC_RAM_MACROS     = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
                     fakeram7_2048x39
LLC_REGFILE_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
LLC_MACROS         = $(LLC_RAM_MACROS) $(LLC_REGFILE_MACROS)

export ADDITIONAL_LEFS += $(foreach m,$(LLC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS += $(foreach m,$(LLC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The platform has no layout of these macros, only their abstracts.
export GDS_ALLOW_EMPTY = (fakeram|fakeregfile).*
