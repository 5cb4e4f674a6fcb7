// APB4 requester for register reads and writes
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_apb_driver_pkg;
  import lnc_pkg::*;

  class lnc_apb_driver;
    virtual lnc_apb_if vif;
    int unsigned timeout;
    int unsigned idle_percent;
    int unsigned transfers;

    function new(virtual lnc_apb_if vif);
      this.vif = vif;
      timeout = 1000;
      idle_percent = 0;
      transfers = 0;
    endfunction

    function void reset_outputs();
      apb_req_t idle;
      idle = '0;
      vif.req <= idle;
    endfunction

    // One transfer; the caller checks slverr. Only one transfer runs at a
    // time, so tests call these from a single thread.
    task transfer(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata, logic [3:0] strobes,
                  output logic [31:0] rdata, output bit slverr);
      apb_req_t next;
      int unsigned waited;
      @(posedge vif.clk_i);
      // No access starts before the block's internal reset has ended
      while (!vif.block_ready) @(posedge vif.clk_i);
      while (($urandom % 100) < idle_percent) @(posedge vif.clk_i);
      next = '0;
      next.paddr = addr;
      next.psel = 1'b1;
      next.pwrite = write;
      next.pwdata = write ? wdata : 32'h0;
      next.pstrb = write ? strobes : 4'h0;
      vif.req <= next;
      @(posedge vif.clk_i);
      next.penable = 1'b1;
      vif.req <= next;
      waited = 0;
      do begin
        @(posedge vif.clk_i);
        waited++;
        if (waited > timeout)
          $fatal(1, "apb: no PREADY for 0x%03h after %0d cycles", addr, timeout);
      end while (!vif.rsp.pready);
      rdata  = vif.rsp.prdata;
      slverr = vif.rsp.pslverr;
      reset_outputs();
      transfers++;
    endtask

    task write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, output bit slverr);
      logic [31:0] unused;
      transfer(1'b1, addr, data, 4'hf, unused, slverr);
    endtask

    task read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data, output bit slverr);
      transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    endtask

    // Register access that must succeed
    task write_ok(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
      bit slverr;
      write(addr, data, slverr);
      if (slverr) $error("apb: write of 0x%08h to 0x%03h answered PSLVERR", data, addr);
    endtask

    task read_ok(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
      bit slverr;
      read(addr, data, slverr);
      if (slverr) $error("apb: read of 0x%03h answered PSLVERR", addr);
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
