[tasks]
m73_equal

[options]
m73_equal: mode prove
m73_equal: depth 2

[engines]
m73_equal: smtbmc bitwuzla

[script]
# The unit's own assertions are left out, because several are rules on its
# inputs that this proof does not assume.
m73_equal: read_slang -DSYNTHESIS -I. --top tsp_hot_tracker_props tsp_pkg.sv tsp_slice_pkg.sv tsp_adv_pkg.sv tsp_hot_tracker.sv tsp_hot_tracker_m73.sv tsp_hot_tracker_props.sv
prep -top tsp_hot_tracker_props
m73_equal: select -assert-count 4 t:$check r:FLAVOR=assert %i

[files]
rtl/include/tsp_assert.svh
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/slice/tsp_hot_tracker.sv
m73_equal: build/formal/mutants/tsp_hot_tracker_m73.sv
formal/tsp_hot_tracker/tsp_hot_tracker_props.sv
