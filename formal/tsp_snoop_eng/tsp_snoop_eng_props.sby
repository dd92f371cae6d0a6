[tasks]
acks_e8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. --top tsp_snoop_eng_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_ram_1p.sv tsp_snoop_eng.sv tsp_snoop_eng_props.sv
prep -top tsp_snoop_eng_props
select -assert-count 5 t:$check r:FLAVOR=assert %i n:*Help* %d

[files]
rtl/include/tsp_assert.svh
build/formal/pkg/tsp_pkg.sv
build/formal/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_1p.sv
rtl/slice/tsp_snoop_eng.sv
formal/tsp_snoop_eng/tsp_snoop_eng_props.sv
