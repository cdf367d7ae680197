// ==========================================================================
// jsn_tb_axis_src.sv : ingest AXI4-Stream source with fault injection
// ==========================================================================

module jsn_tb_axis_src
  import jsn_tlm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         engine_rst_n,
    input  logic [ 63:0] tod_ns,
    input  logic [ 63:0] cycle,
    output logic         tvalid,
    input  logic         tready,
    output logic [511:0] tdata,
    output logic [ 63:0] tkeep,
    output logic         tlast,
    output logic [  6:0] tdest
);

  // ========================================================================
  // Settings and log
  // ========================================================================

  // Tasks change outputs this long after a clock edge. Blocking drives off
  // the edge avoid races with the DUT and between back-to-back calls.
  localparam realtime DriveDelay = 0.1;

  int unsigned            gap_percent = 0;
  int unsigned            max_gap = 3;
  ingest_beat_t           accepted          [$];
  longint unsigned        accepted_count;
  // Read only by functional tests, which the full-size build leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [63:0] last_accept_cycle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [63:0] tod_register;
  bit                     aborted;

  // Set from the call of send until it returns, so a test can tell a
  // transfer about to start from an idle source. The full-size build
  // compiles no test that reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  bit                     sending;
  /* verilator lint_on UNUSEDSIGNAL */

  // A transfer in progress at an engine reset is cut. The port guard takes
  // the rest of it, and none of its beats reach the model.
  bit                     engine_reset;
  bit                     in_transfer;
  bit                     cut;
  int unsigned            cut_transfers;
  int unsigned            cut_beats;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tdest = '0;
    accepted_count = 0;
    sending        = 1'b0;
    engine_reset   = 1'b0;
    in_transfer    = 1'b0;
    cut            = 1'b0;
    cut_transfers  = 0;
    cut_beats      = 0;
  end

  // ========================================================================
  // Transfer task
  // ========================================================================

  // Sends one transfer and returns when its last beat is accepted. An
  // engine reset during the transfer sets aborted, and one at the start
  // skips it. A power-on reset abandons the rest of the transfer.
  task automatic send(input int dest, input byte_queue_t bytes,
                      input ingest_fault_e fault = FaultNone, input int fault_beat = 0,
                      input bit fault_repeat = 1'b0);
    int          beats;
    int unsigned cuts;
    if (dest < 0 || dest > 127) tb_fail($sformatf("TDEST %0d does not fit 7 bits", dest));
    beats = (bytes.size() + IngestBytes - 1) / IngestBytes;
    cuts  = cut_transfers;
    #(DriveDelay);
    aborted = !rst_n || !engine_rst_n;
    if (aborted) return;
    sending = 1'b1;
    for (int b = 0; b < beats; b++) begin
      logic [511:0] data;
      logic [ 63:0] keep;
      logic [  6:0] beat_dest;
      int           count;
      bit           last;

      last  = (b == beats - 1);
      count = last ? bytes.size() - b * IngestBytes : IngestBytes;
      data  = '0;
      for (int i = 0; i < count; i++) data[8*i+:8] = bytes[b*IngestBytes+i];
      keep      = keep_mask(count);
      beat_dest = 7'(dest);

      // injected fault
      if (b == fault_beat || (fault_repeat && b > fault_beat) || (fault == FaultKeepEmpty && last)) begin
        case (fault)
          FaultKeepPartial: keep = keep_mask(IngestBytes / 2);
          FaultKeepHole:    keep[5] = 1'b0;
          FaultDestChange:  beat_dest = 7'(dest ^ 1);
          FaultKeepEmpty:   if (last) keep = '0;
          default: ;
        endcase
      end

      // idle cycles before the beat
      if (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
        int idle;
        idle   = 1 + int'($urandom % max_gap);
        tvalid = 1'b0;
        repeat (idle) begin
          @(posedge clk);
          #(DriveDelay);
        end
      end

      // A transfer not yet started when an engine reset comes is skipped
      if (b == 0 && !engine_rst_n) begin
        tvalid  = 1'b0;
        tlast   = 1'b0;
        aborted = 1'b1;
        sending = 1'b0;
        return;
      end

      tvalid = 1'b1;
      tdata  = data;
      tkeep  = keep;
      tlast  = last;
      tdest  = beat_dest;
      wait_accept();
      if (!rst_n) begin
        tvalid  = 1'b0;
        aborted = 1'b1;
        sending = 1'b0;
        return;
      end
    end
    tvalid  = 1'b0;
    tlast   = 1'b0;
    sending = 1'b0;
    if (cut_transfers != cuts) aborted = 1'b1;
  endtask

  // Returns after the edge that accepts the beat (or one in reset), at the
  // next drive point
  task automatic wait_accept();
    bit done;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      done = !rst_n || tready;
      #(DriveDelay);
    end
  endtask

  // Offers one beat and tells whether it was accepted within cycles. A beat
  // not taken by then stays offered until it is, because a VALID may not
  // be withdrawn.
  task automatic offer(input int dest, input byte_queue_t bytes, input int cycles,
                       output bit accepted_in_time);
    int count;
    logic [511:0] data;
    if (dest < 0 || dest > 127) tb_fail($sformatf("TDEST %0d does not fit 7 bits", dest));
    count = bytes.size() > IngestBytes ? IngestBytes : bytes.size();
    data  = '0;
    for (int i = 0; i < count; i++) data[8*i+:8] = bytes[i];
    #(DriveDelay);
    tvalid = 1'b1;
    tdata = data;
    tkeep = keep_mask(count);
    tlast = 1'b1;
    tdest = 7'(dest);
    accepted_in_time = 1'b0;
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      accepted_in_time = tready;
      #(DriveDelay);
      if (accepted_in_time) break;
    end
    if (!accepted_in_time) wait_accept();
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  task automatic idle();
    #(DriveDelay);
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  // ========================================================================
  // Monitor
  // ========================================================================

  // The sample time is the time-of-day register of the accepting cycle,
  // which holds tod_ns of the cycle before.
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        in_transfer  = 1'b0;
        cut          = 1'b0;
        engine_reset = 1'b0;
      end else if (!engine_rst_n && !engine_reset && in_transfer) begin
        cut = 1'b1;
        cut_transfers++;
      end
      engine_reset = rst_n && !engine_rst_n;
      if (rst_n && tvalid && tready && cut) begin
        cut_beats++;
        last_accept_cycle = cycle;
        if (tlast) begin
          cut         = 1'b0;
          in_transfer = 1'b0;
        end
      end else if (rst_n && tvalid && tready) begin
        ingest_beat_t beat;
        beat.dest        = tdest;
        beat.data        = tdata;
        beat.keep        = tkeep;
        beat.last        = tlast;
        beat.sample_time = tod_register;
        beat.cycle       = cycle;
        accepted.push_back(beat);
        accepted_count++;
        last_accept_cycle = cycle;
        in_transfer = !tlast;
      end
      tod_register <= tod_ns;
    end
  end

endmodule
