+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_ram_2p.sv
rtl/slice/tsp_replay_q.sv
formal/tsp_replay_q/tsp_replay_q_props.sv
formal/tsp_replay_q/tsp_replay_q_props_tb.sv
