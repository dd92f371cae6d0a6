-Irtl/include
+incdir+dv/unit/mig_engine
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_tt_pkg.sv
rtl/pkg/tsp_ctrl_pkg.sv
rtl/pkg/tsp_mig_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_2p.sv
rtl/common/tsp_rr_arb.sv
rtl/top/tsp_token_bucket.sv
rtl/top/tsp_mig_ctx.sv
rtl/top/tsp_mig_out_reg.sv
rtl/top/tsp_mig_fwd.sv
rtl/top/tsp_mig_line_buf.sv
rtl/top/tsp_mig_op_stage.sv
rtl/top/tsp_mig_tt_port.sv
rtl/top/tsp_mig_engine.sv
dv/unit/mig_engine/tb_mig_engine.sv
