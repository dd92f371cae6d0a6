// ============================================================================
// tsp_tb_ram_probe.sv : backdoor into each RAM wrapper's contents
// ============================================================================

// Parameterized by the wrapper's shape, so that every shape gets its own
// class and the upward reference resolves in every instance.
module tsp_tb_ram_probe #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned DEPTH = 1
);
  class access extends tsp_tb_pkg::tsp_ram_access;
    virtual function int unsigned width();
      return WIDTH;
    endfunction
    virtual function int unsigned depth();
      return DEPTH;
    endfunction
    virtual function tsp_tb_pkg::tsp_ram_word_t peek(int unsigned row);
      return tsp_tb_pkg::tsp_ram_word_t'(tsp_ram_1p.mem_q[row]);
    endfunction
    virtual function void poke(int unsigned row, tsp_tb_pkg::tsp_ram_word_t value);
      tsp_ram_1p.mem_q[row] = value;
    endfunction
  endclass

  initial begin
    access handle;
    string path;
    handle = new();
    path = $sformatf("%m");
    tsp_tb_pkg::ram_registry[path] = handle;
  end
endmodule

bind tsp_ram_1p tsp_tb_ram_probe #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_tb_probe ();
