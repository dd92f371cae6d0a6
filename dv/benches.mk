# ============================================================================
# benches.mk : test benches run by make test
# ============================================================================
# $(eval $(call bench,NAME,FILE_LIST,TOP,TEST_LIST,DESIGN_MODULE))
