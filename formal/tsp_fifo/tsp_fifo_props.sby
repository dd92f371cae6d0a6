[tasks]
order_d2
order_d3
order_d4

[options]
mode prove

[engines]
abc pdr

[script]
order_d2: read_slang -DFORMAL -I. -GDEPTH=2 --top tsp_fifo_props tsp_fifo.sv tsp_fifo_props.sv
order_d3: read_slang -DFORMAL -I. -GDEPTH=3 --top tsp_fifo_props tsp_fifo.sv tsp_fifo_props.sv
order_d4: read_slang -DFORMAL -I. -GDEPTH=4 --top tsp_fifo_props tsp_fifo.sv tsp_fifo_props.sv
prep -top tsp_fifo_props
select -assert-count 5 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/common/tsp_fifo.sv
formal/tsp_fifo/tsp_fifo_props.sv
