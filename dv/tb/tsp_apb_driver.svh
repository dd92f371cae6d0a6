// ============================================================================
// tsp_apb_driver.svh : APB4 register access
// ============================================================================

class tsp_apb_driver;
  virtual tsp_tb_if vif;
  int unsigned      timeout = 200;

  function new(virtual tsp_tb_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = 4'hF;
    vif.pprot = 3'b000;
  endfunction

  // setup at a falling edge, access the next, completion sampled at a rising edge
  task automatic access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                        output bit slverr);
    int unsigned waited;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = 4'hF;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) begin
        rdata = vif.prdata;
        slverr = vif.pslverr;
        break;
      end
      waited++;
      if (waited > timeout) begin
        tsp_log::fail($sformatf("APB access to %h never completed", addr));
        rdata = '0;
        slverr = 1'b1;
        break;
      end
    end
    @(negedge vif.clk);
    drive_idle();
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
    access(1'b0, addr, '0, data, slverr);
  endtask

  // checked accesses
  task automatic wr(bit [15:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    tsp_log::check(!slverr, $sformatf("APB write %h to %h got PSLVERR", data, addr));
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    tsp_log::check(!slverr, $sformatf("APB read of %h got PSLVERR", addr));
  endtask
endclass
