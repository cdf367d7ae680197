// ==========================================================================
// jsn_tb_report_src.sv : report ingress AXI4-Stream source
// ==========================================================================

module jsn_tb_report_src
  import jsn_tlm_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] cycle,
    output logic         tvalid,
    input  logic         tready,
    output logic [255:0] tdata,
    output logic [ 31:0] tkeep,
    output logic         tlast,
    output logic         tuser
);

  // ========================================================================
  // Settings and log
  // ========================================================================

  localparam realtime DriveDelay = 0.1;

  int unsigned       gap_percent = 0;
  int unsigned       drop_per_mille = 0;
  report_src_frame_t pending       [$];
  report_src_frame_t sent          [$];
  int unsigned       sent_reports;
  int unsigned       dropped_reports;
  bit                busy;

  initial begin
    tvalid          = 1'b0;
    tdata           = '0;
    tkeep           = '0;
    tlast           = 1'b0;
    tuser           = 1'b0;
    sent_reports    = 0;
    dropped_reports = 0;
    busy            = 1'b0;
  end

  // ========================================================================
  // Frames
  // ========================================================================

  // Queues a frame for the background sender. A report may be lost here at
  // drop_per_mille, as the network would lose it. Returns 0 when lost.
  function automatic bit queue_frame(byte_queue_t bytes, bit error, bit report, int tag = 0);
    report_src_frame_t entry;
    if (report && drop_per_mille != 0 && ($urandom % 1000) < drop_per_mille) begin
      dropped_reports++;
      return 1'b0;
    end
    entry.bytes      = bytes;
    entry.error      = error;
    entry.report     = report;
    entry.tag        = tag;
    entry.last_cycle = 0;
    pending.push_back(entry);
    return 1'b1;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !busy;
  endfunction

  // Sends one frame and returns after its last beat is accepted
  task automatic send_now(inout report_src_frame_t entry);
    int beats;
    beats = (entry.bytes.size() + EgressBytes - 1) / EgressBytes;
    for (int b = 0; b < beats; b++) begin
      while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
        #(DriveDelay);
        tvalid = 1'b0;
        @(posedge clk);
      end
      #(DriveDelay);
      tvalid = 1'b1;
      tdata  = '0;
      tkeep  = '0;
      for (int i = 0; i < EgressBytes; i++) begin
        if (b * EgressBytes + i < entry.bytes.size()) begin
          tdata[8*i+:8] = entry.bytes[b*EgressBytes+i];
          tkeep[i]      = 1'b1;
        end
      end
      tlast = b == beats - 1;
      tuser = b == beats - 1 && entry.error;
      do @(posedge clk); while (!(tready && rst_n));
    end
    entry.last_cycle = cycle;
    #(DriveDelay);
    tvalid = 1'b0;
    tlast  = 1'b0;
    tuser  = 1'b0;
  endtask

  // Offers a lone one-beat frame. Returns the cycles it waited, or -1 when
  // it was not taken within cycles. The beat then stays offered until it
  // is taken, because a VALID may not be withdrawn.
  task automatic offer_beat(input logic [255:0] data, input logic [31:0] keep, input int cycles,
                            output int waited);
    bit accepted;
    busy = 1'b1;
    #(DriveDelay);
    tvalid   = 1'b1;
    tdata    = data;
    tkeep    = keep;
    tlast    = 1'b1;
    tuser    = 1'b0;
    accepted = 1'b0;
    waited   = -1;
    for (int c = 0; c < cycles && !accepted; c++) begin
      @(posedge clk);
      accepted = tready;
      if (accepted) waited = c;
    end
    while (!accepted) begin
      @(posedge clk);
      accepted = tready || !rst_n;
    end
    #(DriveDelay);
    tvalid = 1'b0;
    tlast  = 1'b0;
    busy   = 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while (pending.size() != 0) begin
        report_src_frame_t entry;
        busy  = 1'b1;
        entry = pending.pop_front();
        send_now(entry);
        if (entry.report) sent_reports++;
        sent.push_back(entry);
      end
      busy = 1'b0;
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else tb_defer($sformatf("report port %0d TREADY high in reset", Port));
`endif

endmodule
