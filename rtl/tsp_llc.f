-f rtl/tsp_slice.f
rtl/pkg/tsp_tt_pkg.sv
rtl/pkg/tsp_io_pkg.sv
rtl/pkg/tsp_ctrl_pkg.sv
rtl/pkg/tsp_mig_pkg.sv
rtl/top/tsp_mem_master.sv
rtl/top/tsp_tt_arb.sv
rtl/top/tsp_tt_in.sv
rtl/top/tsp_tt_compare.sv
rtl/top/tsp_tt_answer.sv
rtl/top/tsp_tt.sv
rtl/top/tsp_rr_arb_flat.sv
rtl/top/tsp_io_burst_q.sv
rtl/top/tsp_io_relook.sv
rtl/top/tsp_io_burst_num.sv
rtl/top/tsp_io_accept.sv
rtl/top/tsp_io_rd_path.sv
rtl/top/tsp_io_wr_path.sv
rtl/top/tsp_io_lookup.sv
rtl/top/tsp_io_req_out.sv
rtl/top/tsp_io_notice.sv
rtl/top/tsp_io_bridge.sv
rtl/top/tsp_advisor.sv
rtl/top/tsp_cmd_queue.sv
rtl/top/tsp_fault_log.sv
rtl/top/tsp_ctrl_regs.sv
rtl/top/tsp_ctrl.sv
rtl/top/tsp_token_bucket.sv
rtl/top/tsp_mig_ctx.sv
rtl/top/tsp_mig_out_reg.sv
rtl/top/tsp_mig_fwd.sv
rtl/top/tsp_mig_line_buf.sv
rtl/top/tsp_mig_op_stage.sv
rtl/top/tsp_mig_tt_port.sv
rtl/top/tsp_mig_engine.sv
rtl/top/tsp_llc_top.sv
