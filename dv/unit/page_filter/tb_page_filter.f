+incdir+rtl/include
+incdir+dv/unit/page_filter
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_hold_buf.sv
rtl/slice/tsp_filter_answers.sv
rtl/slice/tsp_filter_drain.sv
rtl/slice/tsp_filter_issue.sv
rtl/slice/tsp_filter_dn.sv
rtl/slice/tsp_filter_check.sv
rtl/slice/tsp_filter_exclude.sv
rtl/slice/tsp_page_filter.sv
dv/unit/page_filter/tb_page_filter.sv
