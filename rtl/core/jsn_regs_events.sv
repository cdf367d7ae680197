// ==========================================================================
// jsn_regs_events.sv : event queue, global counters and interrupt
// ==========================================================================

module jsn_regs_events
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      event_t       = jsn_pkg::event_t,
    parameter type      count_pulse_t = jsn_pkg::count_pulse_t,
    parameter type      swq_status_t  = jsn_pkg::swq_status_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             event_valid_i,
    input  event_t                           event_i,
    input  logic                             unrec_valid_i,
    output logic                             unrec_ready_o,
    input  event_t                           unrec_i,
    input  swq_status_t                      swq_status_i [Cfg.num_ports],
    output logic         [Cfg.num_ports-1:0] swq_pop_o,
    input  count_pulse_t                     count_i,
    input  logic                             access_i,
    input  logic                             write_i,
    input  logic         [     ApbAddrW-1:0] addr_i,
    input  logic         [     ApbDataW-1:0] wdata_i,
    output logic         [     ApbDataW-1:0] rdata_o,
    output logic                             irq_o
);

  localparam int unsigned EventDepth = Cfg.event_depth;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned PointerW = $clog2(EventDepth);
  localparam int unsigned LevelW = $clog2(EventDepth + 1);
  localparam int unsigned CountEnd = int'(RegCountBase) + 4 * NumGlobalCounts;
  localparam int unsigned CountIndexW = $clog2(NumGlobalCounts);

  localparam int unsigned IntCauses = NumIntCauses;
  localparam int unsigned ThresholdW = 7;
  localparam logic [ThresholdW-1:0] ThresholdReset = ThresholdW'(1);
  localparam int unsigned OverflowBit = 31;

  localparam logic [IntCauses-1:0] StickyCauses = IntCauses'((1 << IntEventLost) |
      (1 << IntDramError) | (1 << IntCommitRefused) | (1 << IntIngestError) |
      (1 << IntStrayResponse) | (1 << IntLossCounted));
  localparam int unsigned PopBit = 0;

  logic                           head_valid;
  event_t                         head;
  logic                           pop;
  logic         [     LevelW-1:0] free;
  logic                           unrec_accept;
  logic                           drop_accept;
  logic                           lost;
  logic         [     LevelW-1:0] level_q;
  logic         [   PointerW-1:0] read_ptr_q;
  logic         [   PointerW-1:0] write_ptr_q;
  event_t                         entries_q      [     EventDepth];
  logic                           overflow_q;
  logic         [ ThresholdW-1:0] threshold_q;
  logic         [  IntCauses-1:0] sticky_q;
  logic         [  IntCauses-1:0] sticky_set;
  logic         [  IntCauses-1:0] int_status;
  logic         [  IntCauses-1:0] int_mask_q;
  logic         [  IntCauses-1:0] int_clear;
  logic                           overflow_clear;
  logic                           loss_counted;
  logic                           irq_q;
  logic         [   NumPorts-1:0] swq_pop_q;
  logic         [   NumPorts-1:0] swq_pending;
  count_pulse_t                   increment;
  logic         [           31:0] counts_q       [NumGlobalCounts];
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
      int_mask_q  <= '0;
      threshold_q <= ThresholdReset;
    end else if (access_i && write_i) begin
      if (addr_i == RegIntMask) int_mask_q <= wdata_i[IntCauses-1:0];
      if (addr_i == RegEventThreshold) threshold_q <= wdata_i[ThresholdW-1:0];
    end
  end

  assign count_hit    = (int'(addr_i) >= int'(RegCountBase)) && (int'(addr_i) < CountEnd);
  assign count_offset = addr_i - RegCountBase;
  assign count_index  = CountIndexW'(count_offset >> 2);

  function automatic logic [ApbDataW-1:0] swq_word(input swq_status_t status);
    logic [ApbDataW-1:0] word;
    word        = '0;
    word[13:0]  = status.head_length;
    word[15]    = status.head_error;
    word[23:16] = status.frames;
    return word;
  endfunction

  always_comb begin
    rdata_o = '0;
    if (count_hit) begin
      rdata_o = counts_q[count_index];
    end else begin
      unique case (addr_i)
        RegIntStatus:      rdata_o[IntCauses-1:0] = int_status;
        RegIntMask:        rdata_o[IntCauses-1:0] = int_mask_q;
        RegEventThreshold: rdata_o[ThresholdW-1:0] = threshold_q;
        RegEventLo: begin
          if (head_valid) rdata_o = head.number;
        end
        RegEventHi: begin
          if (head_valid) begin
            rdata_o[31]          = 1'b1;
            rdata_o[30:19]       = head.count;
            rdata_o[18:16]       = 3'(head.kind);
            rdata_o[StreamW-1:0] = head.stream;
          end
        end
        RegEventStatus: begin
          rdata_o[OverflowBit] = overflow_q;
          rdata_o[15:0]        = 16'(level_q);
        end
        RegSwqStatus0:     rdata_o = swq_word(swq_status_i[0]);
        RegSwqStatus1:     rdata_o = swq_word(swq_status_i[NumPorts-1]);
        default:           rdata_o = '0;
      endcase
    end
  end

  // ========================================================================
  // Software queue pop
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swq_pop_q <= '0;
    end else begin
      swq_pop_q    <= '0;
      swq_pop_q[0] <= access_i && write_i && (addr_i == RegSwqPop0) && wdata_i[PopBit];
      swq_pop_q[NumPorts-1] <= access_i && write_i && (addr_i == RegSwqPop1) && wdata_i[PopBit];
    end
  end

  assign swq_pop_o = swq_pop_q;

  // ========================================================================
  // Event queue
  // ========================================================================

  // An EVENT_HI read frees its entry for an event of the same cycle. The
  // unrecoverable event takes the first free entry, so a drop event needs a
  // second one and is lost otherwise.
  assign head_valid = level_q != '0;
  assign head = entries_q[read_ptr_q];
  assign pop = access_i && !write_i && (addr_i == RegEventHi) && head_valid;
  assign free = LevelW'(EventDepth) - level_q + LevelW'(pop);

  assign unrec_ready_o = rst_n && (free != '0);
  assign unrec_accept = unrec_valid_i && unrec_ready_o;
  assign drop_accept = event_valid_i && (free > LevelW'(unrec_accept));
  assign lost = event_valid_i && !drop_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q     <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
    end else begin
      level_q     <= level_q + LevelW'(unrec_accept) + LevelW'(drop_accept) - LevelW'(pop);
      read_ptr_q  <= read_ptr_q + PointerW'(pop);
      write_ptr_q <= write_ptr_q + PointerW'(unrec_accept) + PointerW'(drop_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (unrec_accept) entries_q[write_ptr_q] <= unrec_i;
    if (drop_accept) entries_q[write_ptr_q+PointerW'(unrec_accept)] <= event_i;
  end

  // ========================================================================
  // Interrupt causes
  // ========================================================================

  // A lost drop event and a drop or unrecoverable event of a stream are
  // seen here. The other sticky causes come from the counter pulses.
  assign loss_counted = (event_valid_i && (event_i.kind inside {EvDropOldest, EvDropWrite})) ||
      unrec_accept;

  always_comb begin
    sticky_set                   = '0;
    sticky_set[IntEventLost]     = lost;
    sticky_set[IntDramError]     = count_i[CntReadError] || count_i[CntWriteError];
    sticky_set[IntCommitRefused] = count_i[CntCommitRefused];
    sticky_set[IntIngestError]   = count_i[CntIngestProtocol];
    sticky_set[IntStrayResponse] = count_i[CntStrayWriteResp] || count_i[CntStrayReadResp];
    sticky_set[IntLossCounted]   = loss_counted;
  end

  // A new cause in the cycle of its clear wins, so no cause is missed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      sticky_q   <= '0;
    end else begin
      if (lost) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear) begin
        overflow_q <= 1'b0;
      end

      sticky_q <= sticky_set | (sticky_q & ~int_clear & StickyCauses);
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      swq_pending[port] = swq_status_i[port].frames != '0;
    end
  end

  always_comb begin
    int_status                = sticky_q & StickyCauses;
    int_status[IntEventLevel] = level_q >= LevelW'(threshold_q);
    int_status[IntSwq0]       = swq_pending[0];
    int_status[IntSwq1]       = swq_pending[NumPorts-1];
  end

  // ========================================================================
  // Interrupt
  // ========================================================================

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
  initial begin
    assert ((EventDepth & (EventDepth - 1)) == 0 && NumPorts == 2)
    else
      $fatal(1, "jsn_regs_events: event_depth %0d or num_ports %0d unusable", EventDepth, NumPorts);
    assert ($bits(count_pulse_t) == NumGlobalCounts && CountEnd <= int'(RegPathBase))
    else
      $fatal(
          1,
          "jsn_regs_events: %0d counters do not fit the pulses or the counter block",
          NumGlobalCounts
      );
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level_q) <= EventDepth)
  else $error("jsn_regs_events: queue level %0d beyond %0d", level_q, EventDepth);

  a_unrec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unrec_valid_i && !unrec_ready_o |=> unrec_valid_i && $stable(
      unrec_i
  ))
  else $error("jsn_regs_events: unrecoverable event withdrawn or changed while waiting");

  a_unrec_first :
  assert property (@(posedge clk) disable iff (!rst_n) drop_accept |-> unrec_accept ||
                   !unrec_valid_i)
  else $error("jsn_regs_events: drop event queued while an unrecoverable event waits");

  a_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lost |-> (free == '0) || (free == LevelW'(1) && unrec_accept))
  else $error("jsn_regs_events: drop event lost with %0d entries free", free);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
