// ============================================================================
// tsp_tb_ram_probe.sv : backdoor into each RAM wrapper's contents
// ============================================================================

module tsp_tb_ram_probe;
  class access extends tsp_tb_pkg::tsp_ram_access;
    virtual function int unsigned width();
      return $bits(tsp_ram_1p.mem_q[0]);
    endfunction
    virtual function int unsigned depth();
      return $size(tsp_ram_1p.mem_q);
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

bind tsp_ram_1p tsp_tb_ram_probe u_tb_probe ();
