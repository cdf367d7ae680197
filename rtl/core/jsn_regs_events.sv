// ==========================================================================
// jsn_regs_events.sv : event queue, global counters and interrupt
// ==========================================================================

module jsn_regs_events
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      event_t       = jsn_pkg::event_t,
    parameter type      count_pulse_t = jsn_pkg::count_pulse_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        event_valid_i,
    input  event_t                      event_i,
    input  count_pulse_t                count_i,
    input  logic                        access_i,
    input  logic                        write_i,
    input  logic         [ApbAddrW-1:0] addr_i,
    input  logic         [ApbDataW-1:0] wdata_i,
    output logic         [ApbDataW-1:0] rdata_o,
    output logic                        irq_o
);

  localparam int unsigned EventDepth = Cfg.event_depth;
  localparam int unsigned CountEnd = int'(RegCountBase) + 4 * NumGlobalCounts;
  localparam int unsigned CountIndexW = $clog2(NumGlobalCounts);

  // jsn_fifo registers in_ready, so a full FIFO refuses a push even when it
  // is popped in the same cycle. One spare entry lets the queue take an event
  // in the cycle that software pops a full queue.
  localparam int unsigned FifoDepth = EventDepth + 1;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);

  localparam int unsigned IntCauses = 3;
  localparam int unsigned CauseNotEmpty = 0;
  localparam int unsigned CauseOverflow = 1;
  localparam int unsigned CauseDramError = 2;
  localparam int unsigned OverflowBit = 31;

  logic                           head_valid;
  event_t                         head;
  logic                           pop;
  logic                           accept;
  logic                           lost;
  logic                           fifo_in_ready;
  logic         [     LevelW-1:0] level;
  logic                           overflow_q;
  logic                           int_overflow_q;
  logic                           int_dram_error_q;
  logic         [  IntCauses-1:0] int_status;
  logic         [  IntCauses-1:0] int_mask_q;
  logic         [  IntCauses-1:0] int_clear;
  logic                           overflow_clear;
  logic                           dram_error;
  logic                           irq_q;
  count_pulse_t                   increment;
  logic         [           31:0] counts_q         [NumGlobalCounts];
  logic                           count_hit;
  logic         [   ApbAddrW-1:0] count_offset;
  logic         [CountIndexW-1:0] count_index;

  // ========================================================================
  // Register access
  // ========================================================================

  assign int_clear = (access_i && write_i && addr_i == RegIntStatus) ? wdata_i[IntCauses-1:0] : '0;
  assign overflow_clear = access_i && write_i && (addr_i == RegEventStatus) && wdata_i[OverflowBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mask_q <= '0;
    end else if (access_i && write_i && addr_i == RegIntMask) begin
      int_mask_q <= wdata_i[IntCauses-1:0];
    end
  end

  assign count_hit    = (int'(addr_i) >= int'(RegCountBase)) && (int'(addr_i) < CountEnd);
  assign count_offset = addr_i - RegCountBase;
  assign count_index  = CountIndexW'(count_offset >> 2);

  always_comb begin
    rdata_o = '0;
    if (count_hit) begin
      rdata_o = counts_q[count_index];
    end else begin
      unique case (addr_i)
        RegIntStatus: rdata_o[IntCauses-1:0] = int_status;
        RegIntMask:   rdata_o[IntCauses-1:0] = int_mask_q;
        RegEventLo: begin
          if (head_valid) rdata_o = head.number;
        end
        RegEventHi: begin
          if (head_valid) begin
            rdata_o[31]          = 1'b1;
            rdata_o[18:16]       = 3'(head.kind);
            rdata_o[StreamW-1:0] = head.stream;
          end
        end
        RegEventStatus: begin
          rdata_o[OverflowBit] = overflow_q;
          rdata_o[15:0]        = 16'(level);
        end
        default:      rdata_o = '0;
      endcase
    end
  end

  // ========================================================================
  // Event queue
  // ========================================================================

  assign pop    = access_i && !write_i && (addr_i == RegEventHi) && head_valid;
  assign accept = event_valid_i && ((int'(level) < EventDepth) || pop);
  assign lost   = event_valid_i && !accept;

  jsn_fifo #(
      .T           (event_t),
      .DEPTH       (FifoDepth),
      .FALL_THROUGH(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (fifo_in_ready),
      .in_data  (event_i),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .level    (level)
  );

  // ========================================================================
  // Sticky flags
  // ========================================================================

  // A new cause in the cycle of its clear wins, so no cause is missed
  assign dram_error = count_i[CntWriteError] || count_i[CntReadError];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q       <= 1'b0;
      int_overflow_q   <= 1'b0;
      int_dram_error_q <= 1'b0;
    end else begin
      if (lost) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear) begin
        overflow_q <= 1'b0;
      end

      if (lost) begin
        int_overflow_q <= 1'b1;
      end else if (int_clear[CauseOverflow]) begin
        int_overflow_q <= 1'b0;
      end

      if (dram_error) begin
        int_dram_error_q <= 1'b1;
      end else if (int_clear[CauseDramError]) begin
        int_dram_error_q <= 1'b0;
      end
    end
  end

  always_comb begin
    int_status                 = '0;
    int_status[CauseNotEmpty]  = head_valid;
    int_status[CauseOverflow]  = int_overflow_q;
    int_status[CauseDramError] = int_dram_error_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(int_status & int_mask_q);
    end
  end

  assign irq_o = irq_q;

  // ========================================================================
  // Global counters
  // ========================================================================

  always_comb begin
    increment                = count_i;
    increment[CntEventsLost] = count_i[CntEventsLost] || lost;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NumGlobalCounts; index++) counts_q[index] <= '0;
    end else begin
      for (int index = 0; index < NumGlobalCounts; index++) begin
        if (increment[index]) counts_q[index] <= counts_q[index] + 32'd1;
      end
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= EventDepth)
  else $error("jsn_regs_events: queue level %0d beyond %0d", level, EventDepth);

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> fifo_in_ready)
  else $error("jsn_regs_events: accepted event refused by the FIFO");

  a_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> int'(level) == EventDepth)
  else $error("jsn_regs_events: event lost below a full queue");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
