[tasks]
lines_n4

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. --top tsp_wbb_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_ram_2p.sv tsp_wbb.sv tsp_wbb_props.sv
prep -top tsp_wbb_props
select -assert-count 13 t:$check r:FLAVOR=assert %i n:*Help* %d

[files]
rtl/include/tsp_assert.svh
build/formal/pkg/tsp_pkg.sv
build/formal/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_2p.sv
rtl/slice/tsp_wbb.sv
formal/tsp_wbb/tsp_wbb_props.sv
