// APB master on clk_core
`timescale 1ns/1ps

interface apb_if (input logic clk);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
  end
endinterface

package tb_apb;
  import tb_pkg::*;

  // A class rather than module tasks, so that Verilator does not inline every access into
  // every test.
  class apb_master;
    virtual apb_if vif;
    int unsigned max_wait = 20000;
    int unsigned accesses;
    bit          busy;
    bit          start_now;   // next access starts in the current cycle, for the reset cases
    bit          dead;        // set by a pready time-out, cleared by the next core reset release

    function new(virtual apb_if vif);
      this.vif = vif;
    endfunction

    // Signals change on the falling edge and are sampled on the rising one, so the testbench
    // never races the switch's flops.
    task transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      int waits = 0;
      while (busy) @(negedge vif.clk);
      if (dead) begin
        rdata = 0;
        err = 1;
        return;
      end
      busy = 1;

      if (start_now) start_now = 0;
      else @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strb : 4'h0;

      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (vif.pready !== 1'b0) fail($sformatf("APB pready is %b at %04x", vif.pready, addr));
        if (++waits > max_wait) begin
          fail($sformatf("APB %s at %04x got no pready in %0d cycles", write ? "write" : "read", addr, waits));
          dead = 1;
          break;
        end
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      accesses++;
      if (dead) err = 1;
      else if (write) tb_model::reg_write(addr, wdata, strb, err);
      else tb_model::reg_read(addr, rdata, err);

      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
      busy = 0;
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data, output bit err,
               input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      transfer(1, addr, data, strb, unused, err);
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output bit err);
      transfer(0, addr, 0, 4'h0, data, err);
    endtask

    // Shorthands that fail the test on pslverr
    task wr(input logic [15:0] addr, input logic [31:0] data);
      bit err;
      write(addr, data, err);
      if (err) fail($sformatf("APB write %04x = %08x returned pslverr", addr, data));
    endtask

    task rd(input logic [15:0] addr, output logic [31:0] data);
      bit err;
      read(addr, data, err);
      if (err) fail($sformatf("APB read %04x returned pslverr", addr));
    endtask
  endclass

endpackage
