[tasks]
rename_ack
rename_cover
m38_equal

[options]
rename_ack: mode prove
m38_equal: mode prove
rename_cover: mode cover
rename_cover: depth 12
m38_equal: depth 2

[engines]
rename_ack: abc pdr
rename_cover: smtbmc bitwuzla
m38_equal: smtbmc bitwuzla

[script]
# The unit's own assertions are left out, because several are rules on its
# inputs that these proofs do not assume.
rename_ack: read_slang -DSYNTHESIS -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_page_filter.sv tsp_page_filter_props.sv
rename_cover: read_slang -DSYNTHESIS -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_page_filter.sv tsp_page_filter_props.sv
m38_equal: read_slang -DSYNTHESIS -DM38_EQUAL -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_page_filter.sv tsp_page_filter_m38.sv tsp_page_filter_props.sv
prep -top tsp_page_filter_props
rename_ack: select -assert-count 3 t:$check r:FLAVOR=assert %i
rename_cover: select -assert-count 3 t:$check r:FLAVOR=assert %i
rename_cover: select -assert-count 1 t:$check r:FLAVOR=cover %i
m38_equal: select -assert-count 2 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_hold_buf.sv
rtl/slice/tsp_page_filter.sv
build/formal/mutants/tsp_page_filter_m38.sv
formal/tsp_page_filter/tsp_page_filter_props.sv
