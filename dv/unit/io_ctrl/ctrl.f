-Irtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/pkg/tsp_ctrl_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/top/tsp_rr_arb_flat.sv
rtl/top/tsp_advisor.sv
rtl/top/tsp_fault_log.sv
rtl/top/tsp_cmd_queue.sv
rtl/top/tsp_ctrl_regs.sv
rtl/top/tsp_ctrl.sv
dv/unit/io_ctrl/tb_ctrl.sv
