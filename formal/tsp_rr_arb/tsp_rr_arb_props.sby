[tasks]
fair_n3
fair_n4

[options]
mode prove

[engines]
abc pdr

[script]
fair_n3: read_slang -DFORMAL -I. -GN=3 --top tsp_rr_arb_props tsp_rr_arb.sv tsp_rr_arb_props.sv
fair_n4: read_slang -DFORMAL -I. -GN=4 --top tsp_rr_arb_props tsp_rr_arb.sv tsp_rr_arb_props.sv
prep -top tsp_rr_arb_props
fair_n3: select -assert-count 7 t:$check r:FLAVOR=assert %i
fair_n4: select -assert-count 8 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/common/tsp_rr_arb.sv
formal/tsp_rr_arb/tsp_rr_arb_props.sv
