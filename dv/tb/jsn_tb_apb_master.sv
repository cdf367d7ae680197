// ==========================================================================
// jsn_tb_apb_master.sv : APB4 master with access watchdog
// ==========================================================================

module jsn_tb_apb_master
  import jsn_tlm_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [19:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  // ========================================================================
  // Settings and status
  // ========================================================================

  // Outputs change this long after a clock edge, see the ingest source
  localparam realtime DriveDelay = 0.1;

  int unsigned watchdog_cycles = 4096;
  int unsigned pready_bound = 64;
  bit          trace = 1'b0;
  int unsigned last_wait_cycles;
  int unsigned longest_wait;
  int unsigned next_ticket;
  int unsigned serving;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    longest_wait = 0;
    next_ticket  = 0;
    serving      = 0;
  end

  // ========================================================================
  // Access
  // ========================================================================

  // One transfer: setup phase, then access phase until PREADY. Fails the
  // test when PREADY stays low for watchdog_cycles.
  // Accesses from several threads take turns by ticket, so a software
  // thread can read events while a test programs registers.
  task automatic access (input bit write, input int unsigned addr, input int unsigned wdata,
                         input logic [3:0] strb, output int unsigned rdata, output bit error);
    int unsigned ticket;
    ticket = next_ticket;
    next_ticket++;
    while (serving != ticket) @(posedge clk);
    #(DriveDelay);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 20'(addr);
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'b000;
    @(posedge clk);
    #(DriveDelay);
    penable = 1'b1;
    last_wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_wait_cycles++;
      if (last_wait_cycles == pready_bound + 1)
        tb_defer($sformatf(
                 "APB access to 0x%05h held PREADY low for more than %0d cycles", addr, pready_bound));
      if (last_wait_cycles >= watchdog_cycles)
        tb_fail($sformatf(
                "APB access to 0x%05h held PREADY low for %0d cycles", addr, last_wait_cycles));
    end
    if (last_wait_cycles > longest_wait) longest_wait = last_wait_cycles;
    rdata = prdata;
    error = pslverr;
    if (trace)
      $display(
          "%t APB %s 0x%05h data 0x%08h strobes %b error %0b waits %0d",
          $time,
          write ? "write" : "read ",
          addr,
          write ? wdata : rdata,
          strb,
          error,
          last_wait_cycles
      );
    #(DriveDelay);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    serving++;
  endtask

  task automatic write(input int unsigned addr, input int unsigned data);
    int unsigned unused;
    bit          error;
    access (1'b1, addr, data, 4'hF, unused, error);
    if (error) tb_fail($sformatf("APB write 0x%08h to 0x%05h got PSLVERR", data, addr));
  endtask

  task automatic read(input int unsigned addr, output int unsigned data);
    bit error;
    access (1'b0, addr, 0, 4'h0, data, error);
    if (error) tb_fail($sformatf("APB read of 0x%05h got PSLVERR", addr));
  endtask

  task automatic write_expect_error(input int unsigned addr, input int unsigned data,
                                    input logic [3:0] strb = 4'hF);
    int unsigned unused;
    bit          error;
    access (1'b1, addr, data, strb, unused, error);
    if (!error)
      tb_fail($sformatf("APB write to 0x%05h (strobes %b) completed without PSLVERR", addr, strb));
  endtask

  task automatic read_expect_error(input int unsigned addr);
    int unsigned unused;
    bit          error;
    access (1'b0, addr, 0, 4'h0, unused, error);
    if (!error) tb_fail($sformatf("APB read of 0x%05h completed without PSLVERR", addr));
  endtask

  // ========================================================================
  // Assertions
  // ========================================================================

  // An asynchronous reset is modelled by its edge in Verilator, so a flop
  // whose reset net starts low from a random initial state is cleared only
  // at the first clock edge. The reset levels are checked from the second edge on,
  // because a chip's level-sensitive reset holds them from time 0.
  bit past_first_edge = 1'b0;

  initial begin
    @(posedge clk);
    past_first_edge <= 1'b1;
  end

`ifndef SYNTHESIS
  ready_in_reset :
  assert property (@(posedge clk) !rst_n && past_first_edge |-> pready)
  else tb_defer("PREADY low in reset");

  refused_in_reset :
  assert property (@(posedge clk) !rst_n && past_first_edge && psel && penable |-> pslverr)
  else tb_defer("access phase in reset completed without PSLVERR");
`endif

endmodule
