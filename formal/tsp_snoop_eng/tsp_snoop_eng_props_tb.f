+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_1p.sv
rtl/slice/tsp_snoop_eng.sv
formal/tsp_snoop_eng/tsp_snoop_eng_props.sv
formal/tsp_snoop_eng/tsp_snoop_eng_props_tb.sv
