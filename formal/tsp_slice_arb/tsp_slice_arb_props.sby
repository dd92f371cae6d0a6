[tasks]
sets_full

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. --top tsp_slice_arb_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_arb_stage.sv tsp_arb_held.sv tsp_arb_room.sv tsp_arb_set_hazard.sv tsp_slice_arb.sv tsp_slice_arb_props.sv
prep -top tsp_slice_arb_props
select -assert-count 2 t:$check r:FLAVOR=assert %i n:*Help* %d

[files]
rtl/include/tsp_assert.svh
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_arb_stage.sv
rtl/slice/tsp_arb_held.sv
rtl/slice/tsp_arb_room.sv
rtl/slice/tsp_arb_set_hazard.sv
rtl/slice/tsp_slice_arb.sv
formal/tsp_slice_arb/tsp_slice_arb_props.sv
