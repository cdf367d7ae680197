// ==========================================================================
// jsn_tb_read_trace.sv : DRAM read bursts and beats at the pins
// ==========================================================================

module jsn_tb_read_trace (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] cycle,
    input logic [ 3:0] arid,
    input logic [39:0] araddr,
    input logic [ 7:0] arlen,
    input logic        arvalid,
    input logic        arready,
    input logic [ 3:0] rid,
    input logic        rvalid,
    input logic        rready
);

  // ========================================================================
  // Logs
  // ========================================================================

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned cycle;
    longint unsigned done;
  } burst_t;

  typedef struct {
    longint unsigned addr;
    int              burst;
    longint unsigned cycle;
  } beat_t;

  typedef struct {
    int          burst;
    int unsigned sent;
  } open_t;

  bit     enable;
  burst_t bursts[$];
  beat_t  beats [$];
  open_t  open  [16][$];

  // ========================================================================
  // Capture
  // ========================================================================

  // A beat on an ID with no burst open is logged at address 0 with burst
  // -1. Such a beat can only come from a burst issued before a reset.
  initial begin
    enable = $test$plusargs("LATMON");
    forever begin
      @(posedge clk);
      if (!enable) continue;
      if (!rst_n) begin
        foreach (open[id]) open[id].delete();
        continue;
      end

      if (rvalid && rready) begin
        if (open[rid].size() == 0) begin
          beats.push_back('{addr: 0, burst: -1, cycle: cycle});
        end else begin
          int burst;
          burst = open[rid][0].burst;
          beats.push_back('{addr: bursts[burst].addr + 64 * longint'(open[rid][0].sent),
                            burst: burst, cycle: cycle});
          open[rid][0].sent++;
          if (open[rid][0].sent == bursts[burst].beats) begin
            bursts[burst].done = cycle;
            void'(open[rid].pop_front());
          end
        end
      end

      if (arvalid && arready) begin
        bursts.push_back('{addr: longint'(araddr), beats: int'(arlen) + 1, cycle: cycle, done: 0});
        open[arid].push_back('{burst: bursts.size() - 1, sent: 0});
      end
    end
  end

endmodule
