[tasks]
slots_n4

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. --top tsp_replay_q_props tsp_pkg.sv tsp_slice_pkg.sv tsp_ram_2p.sv tsp_replay_q.sv tsp_replay_q_props.sv
prep -top tsp_replay_q_props
select -assert-count 8 t:$check r:FLAVOR=assert %i n:*Help* %d
select -assert-count 67 t:$check r:FLAVOR=assert %i n:*Help* %i

[files]
rtl/include/tsp_assert.svh
build/formal/pkg/tsp_pkg.sv
build/formal/pkg/tsp_slice_pkg.sv
rtl/common/tsp_ram_2p.sv
rtl/slice/tsp_replay_q.sv
formal/tsp_replay_q/tsp_replay_q_props.sv
