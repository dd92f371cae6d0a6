+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_2p.sv
rtl/slice/tsp_wbb.sv
formal/tsp_wbb/tsp_wbb_props.sv
formal/tsp_wbb/tsp_wbb_props_tb.sv
