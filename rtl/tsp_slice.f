-f rtl/tsp_common.f
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/slice/tsp_tag_array.sv
rtl/slice/tsp_data_array.sv
rtl/slice/tsp_rrip.sv
rtl/slice/tsp_slice_ingress.sv
rtl/slice/tsp_arb_stage.sv
rtl/slice/tsp_arb_held.sv
rtl/slice/tsp_arb_room.sv
rtl/slice/tsp_arb_set_hazard.sv
rtl/slice/tsp_slice_arb.sv
rtl/slice/tsp_slice_tag_row.sv
rtl/slice/tsp_slice_tag_decide.sv
rtl/slice/tsp_slice_pipe_tag.sv
rtl/slice/tsp_slice_pipe_data.sv
rtl/slice/tsp_mshr.sv
rtl/slice/tsp_replay_q.sv
rtl/slice/tsp_wbb.sv
rtl/slice/tsp_snoop_eng.sv
rtl/slice/tsp_slice_egress.sv
rtl/slice/tsp_hot_tracker.sv
rtl/slice/tsp_hold_buf.sv
rtl/slice/tsp_filter_answers.sv
rtl/slice/tsp_filter_drain.sv
rtl/slice/tsp_filter_issue.sv
rtl/slice/tsp_filter_dn.sv
rtl/slice/tsp_filter_check.sv
rtl/slice/tsp_filter_exclude.sv
rtl/slice/tsp_page_filter.sv
rtl/slice/tsp_color_mon.sv
rtl/slice/tsp_fault_merge.sv
rtl/slice/tsp_slice_io_rsp.sv
rtl/slice/tsp_slice_link.sv
rtl/slice/tsp_slice.sv
