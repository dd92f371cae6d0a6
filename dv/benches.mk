# ============================================================================
# benches.mk : test benches run by make test
# ============================================================================
# $(eval $(call bench,NAME,FILE_LIST,TOP,TEST_LIST,DESIGN_MODULE))

$(eval $(call bench,secded,dv/unit/arrays/tb_secded.f,tb_secded,dv/unit/default.list,tb_secded_check))
$(eval $(call bench,common,dv/unit/arrays/tb_common.f,tb_common,dv/unit/default.list,tsp_fifo))
$(eval $(call bench,arrays,dv/unit/arrays/tb_arrays.f,tb_arrays,dv/unit/default.list,tsp_tag_array))
$(eval $(call bench,wbb_snoop,dv/unit/miss_side/tb_wbb_snoop.f,tb_wbb_snoop,dv/unit/miss_side/tb_wbb_snoop.list,tsp_wbb))
$(eval $(call bench,color_mon,dv/unit/miss_side/tb_color_mon.f,tb_color_mon,dv/unit/miss_side/tb_color_mon.list,tsp_color_mon))
$(eval $(call bench,egress,dv/unit/miss_side/tb_egress.f,tb_egress,dv/unit/miss_side/tb_egress.list,tsp_slice_egress))
$(eval $(call bench,page_filter,dv/unit/page_filter/tb_page_filter.f,tb_page_filter,dv/unit/page_filter/tb_page_filter.list,tsp_page_filter))
$(eval $(call bench,fault_merge,dv/unit/miss_side/tb_fault_merge.f,tb_fault_merge,dv/unit/miss_side/tb_fault_merge.list,tsp_fault_merge))
$(eval $(call bench,hot_tracker,dv/unit/tracker/tb_hot_tracker.f,tb_hot_tracker,dv/unit/tracker/tb_hot_tracker.list,tsp_hot_tracker))
$(eval $(call bench,io_bridge,dv/unit/io_ctrl/io_bridge.f,tb,dv/unit/default.list,tsp_io_bridge))
$(eval $(call bench,ctrl,dv/unit/io_ctrl/ctrl.f,tb,dv/unit/default.list,tsp_ctrl))
$(eval $(call bench,mem_master,dv/unit/top_units/tb_mem_master.f,tb_mem_master,dv/unit/default.list,tsp_mem_master))
$(eval $(call bench,tt,dv/unit/top_units/tb_tt.f,tb_tt,dv/unit/default.list,tsp_tt))
$(eval $(call bench,slice_smoke,dv/unit/slice_smoke/tb_slice_smoke.f,tb_slice_smoke,dv/unit/default.list,tsp_slice))
# The slice testbench's test tasks compile into one very large function, which the compiler
# takes over 20 minutes to optimize, so it is built without optimization.
$(eval $(call bench,slice,dv/slice_tb/slice_tb.f,tb_slice,dv/slice_tb/tests.list,tsp_slice,-CFLAGS -O0))
$(eval $(call bench,slice_layout,dv/slice_tb/slice_tb_layout.f,tb_slice,dv/slice_tb/tests_layout.list,tsp_slice,-CFLAGS -O0))
$(eval $(call bench,top,dv/tb/tb.f,tb_top,dv/tests/tests.list,tsp_llc_top,$(VL_OPT) $(COV_BUILD_FLAGS),$(COV_RUN_ARGS)))
$(eval $(call bench,top_smoke,dv/unit/top_units/tb_llc_top_smoke.f,tb_llc_top_smoke,dv/unit/default.list,tsp_llc_top))
$(eval $(call bench,advisor,dv/unit/advisor/tb_advisor.f,tb_advisor,dv/unit/advisor/tb_advisor.list,tsp_advisor))
$(eval $(call bench,mig_engine,dv/unit/mig_engine/tb_mig_engine.f,tb_mig_engine,dv/unit/mig_engine/tb_mig_engine.list,tsp_mig_engine))
