// ============================================================================
// tsp_tb_ram_probe.sv : backdoor into each RAM wrapper's contents
// ============================================================================

// Requests are served by module-level code, because a class declared here
// would reach one wrapper instance only in some simulators.
module tsp_tb_ram_probe #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned DEPTH = 1
);
  string path;

  initial begin
    tsp_tb_pkg::tsp_ram_shape_t shape;
    path = $sformatf("%m");
    shape.width = WIDTH;
    shape.depth = DEPTH;
    tsp_tb_pkg::ram_registry[path] = shape;
  end

  always @(tsp_tb_pkg::ram_go) begin
    if (tsp_tb_pkg::ram_req.path == path) begin
      if (tsp_tb_pkg::ram_req.write) tsp_ram_1p.mem_q[tsp_tb_pkg::ram_req.row] = tsp_tb_pkg::ram_req.value;
      tsp_tb_pkg::ram_rsp = tsp_tb_pkg::tsp_ram_word_t'(tsp_ram_1p.mem_q[tsp_tb_pkg::ram_req.row]);
      ->tsp_tb_pkg::ram_done;
    end
  end
endmodule

bind tsp_ram_1p tsp_tb_ram_probe #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_tb_probe ();
