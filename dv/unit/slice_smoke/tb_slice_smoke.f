+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_secded_enc.sv
rtl/common/tsp_secded_dec.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/slice/tsp_tag_array.sv
rtl/slice/tsp_data_array.sv
rtl/slice/tsp_rrip.sv
rtl/slice/tsp_slice_ingress.sv
rtl/slice/tsp_slice_arb.sv
rtl/slice/tsp_slice_pipe_tag.sv
rtl/slice/tsp_slice_pipe_data.sv
rtl/slice/tsp_mshr.sv
rtl/slice/tsp_replay_q.sv
rtl/slice/tsp_wbb.sv
rtl/slice/tsp_snoop_eng.sv
rtl/slice/tsp_slice_egress.sv
rtl/slice/tsp_color_mon.sv
rtl/slice/tsp_fault_merge.sv
rtl/slice/tsp_slice.sv
dv/unit/slice_smoke/tb_slice_smoke.sv
