+incdir+rtl/include
rtl/common/tsp_fifo.sv
formal/tsp_fifo/tsp_fifo_props.sv
formal/tsp_fifo/tsp_fifo_props_tb.sv
