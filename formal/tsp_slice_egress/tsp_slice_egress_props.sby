[tasks]
order_d4
order_d6
credit_slice
progress_d4
progress_slice

[options]
mode prove
depth 3

[engines]
order_d4:       smtbmc bitwuzla
order_d6:       smtbmc bitwuzla
credit_slice:   abc pdr
progress_d4:    abc pdr
progress_slice: abc pdr

[script]
order_d4:       read_slang -DFORMAL -I. -GDEPTH=4 -GPIPE_STAGES=1 -GRSP_RESERVE=3 --top tsp_slice_egress_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_rr_arb.sv tsp_slice_egress.sv tsp_slice_egress_props.sv
order_d6:       read_slang -DFORMAL -I. -GDEPTH=6 -GPIPE_STAGES=2 -GRSP_RESERVE=4 --top tsp_slice_egress_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_rr_arb.sv tsp_slice_egress.sv tsp_slice_egress_props.sv
credit_slice:   read_slang -DFORMAL -DEGRESS_NO_TRACK -I. --top tsp_slice_egress_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_rr_arb.sv tsp_slice_egress.sv tsp_slice_egress_props.sv
progress_d4:    read_slang -DFORMAL -DEGRESS_DN_ALWAYS_READY -I. -GDEPTH=4 -GPIPE_STAGES=1 -GRSP_RESERVE=3 -GWAIT_BOUND=12 --top tsp_slice_egress_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_rr_arb.sv tsp_slice_egress.sv tsp_slice_egress_props.sv
progress_slice: read_slang -DFORMAL -DEGRESS_DN_ALWAYS_READY -I. -GWAIT_BOUND=17 --top tsp_slice_egress_props tsp_pkg.sv tsp_slice_pkg.sv tsp_arb_pkg.sv tsp_rr_arb.sv tsp_slice_egress.sv tsp_slice_egress_props.sv
prep -top tsp_slice_egress_props
order_d4:       select -assert-count 12 t:$check r:FLAVOR=assert %i
order_d6:       select -assert-count 12 t:$check r:FLAVOR=assert %i
credit_slice:   select -assert-count 9 t:$check r:FLAVOR=assert %i
progress_d4:    select -assert-count 12 t:$check r:FLAVOR=assert %i
progress_slice: select -assert-count 12 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_slice_egress.sv
formal/tsp_slice_egress/tsp_slice_egress_props.sv
