[tasks]
rename_ack
rename_cover
m38_equal
fence_bmc

[options]
rename_ack: mode prove
fence_bmc: mode bmc
fence_bmc: depth 15
m38_equal: mode prove
rename_cover: mode cover
rename_cover: depth 12
m38_equal: depth 2

[engines]
rename_ack: abc pdr
fence_bmc: smtbmc bitwuzla
rename_cover: smtbmc bitwuzla
m38_equal: smtbmc bitwuzla

[script]
# The unit's own assertions are left out, because several are rules on its
# inputs that these proofs do not assume.
rename_ack: read_slang -DSYNTHESIS -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_filter_answers.sv tsp_filter_drain.sv tsp_filter_issue.sv tsp_filter_dn.sv tsp_filter_check.sv tsp_filter_exclude.sv tsp_page_filter.sv tsp_page_filter_props.sv
rename_cover: read_slang -DSYNTHESIS -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_filter_answers.sv tsp_filter_drain.sv tsp_filter_issue.sv tsp_filter_dn.sv tsp_filter_check.sv tsp_filter_exclude.sv tsp_page_filter.sv tsp_page_filter_props.sv
fence_bmc: read_slang -DSYNTHESIS -DFENCE_RULE -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_filter_answers.sv tsp_filter_drain.sv tsp_filter_issue.sv tsp_filter_dn.sv tsp_filter_check.sv tsp_filter_exclude.sv tsp_page_filter.sv tsp_page_filter_props.sv
m38_equal: read_slang -DSYNTHESIS -DM38_EQUAL -I. --top tsp_page_filter_props tsp_pkg.sv tsp_slice_pkg.sv tsp_fifo.sv tsp_rr_arb.sv tsp_hold_buf.sv tsp_filter_answers.sv tsp_filter_drain.sv tsp_filter_issue.sv tsp_filter_dn.sv tsp_filter_check.sv tsp_filter_exclude.sv tsp_page_filter.sv tsp_page_filter_m38.sv tsp_page_filter_props.sv
prep -top tsp_page_filter_props
rename_ack: select -assert-count 3 t:$check r:FLAVOR=assert %i
rename_cover: select -assert-count 3 t:$check r:FLAVOR=assert %i
rename_cover: select -assert-count 1 t:$check r:FLAVOR=cover %i
fence_bmc: select -assert-count 5 t:$check r:FLAVOR=assert %i
m38_equal: select -assert-count 2 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_hold_buf.sv
rtl/slice/tsp_filter_answers.sv
rtl/slice/tsp_filter_drain.sv
rtl/slice/tsp_filter_issue.sv
rtl/slice/tsp_filter_dn.sv
rtl/slice/tsp_filter_check.sv
rtl/slice/tsp_filter_exclude.sv
rtl/slice/tsp_page_filter.sv
m38_equal: build/formal/mutants/tsp_page_filter_m38.sv
formal/tsp_page_filter/tsp_page_filter_props.sv
