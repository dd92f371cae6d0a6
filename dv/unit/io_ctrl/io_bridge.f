-Irtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_io_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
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
dv/unit/io_ctrl/tb_io_bridge.sv
