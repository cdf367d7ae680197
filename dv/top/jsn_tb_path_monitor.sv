// ==========================================================================
// jsn_tb_path_monitor.sv : path token bucket replica on the egress ports
// ==========================================================================

module jsn_tb_path_monitor
  import jsn_tlm_pkg::*;
  import jsn_tlm_rate_pkg::*;
#(
    parameter int NumPaths = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ 63:0]        cycle,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ 19:0]        paddr,
    input logic [ 31:0]        pwdata,
    input logic                pready,
    input logic                pslverr,
    input logic [  1:0]        tvalid,
    input logic [  1:0]        tready,
    input logic [  1:0][255:0] tdata,
    input logic [  1:0][ 31:0] tkeep,
    input logic [  1:0]        tlast,
    input logic [  1:0]        tuser
);

  // ========================================================================
  // Types and state
  // ========================================================================

  localparam longint Unit = 64'd16777216;
  localparam int     HeaderBytes = 100;

  typedef struct {
    longint unsigned from;
    int unsigned     rate;
  } segment_t;

  // Rate bounds in force from each segment's first cycle, level in bytes
  // scaled by 2^24 so the 8.24 rate adds without rounding
  segment_t        segments   [int][$];
  longint          level      [int];
  longint unsigned level_cycle[int];
  int unsigned     depth      [int];
  bit              law_used   [int];
  longint          lowest     [int];
  longint unsigned charged    [int];
  int unsigned     frames     [int];
  longint unsigned window_from[int];
  longint unsigned window_sent[int];
  int unsigned     violations;
  int unsigned     short_aborts;
  path_departure_t departures [$];
  bit              trace;

  bit              in_frame   [2];
  bit              parsed     [2];
  byte unsigned    head       [2][$];
  longint unsigned start      [2];

  initial begin
    clear();
    trace = $test$plusargs("PATH_TRACE");
  end

  function automatic void clear();
    for (int p = 0; p < NumPaths; p++) begin
      segments[p].delete();
      segments[p].push_back('{from: 0, rate: 0});
      level[p]       = 0;
      level_cycle[p] = 0;
      depth[p]       = 0;
      law_used[p]    = 1'b0;
      lowest[p]      = 64'h7FFF_FFFF_FFFF_FFFF;
      charged[p]     = 0;
      frames[p]      = 0;
      window_from[p] = 0;
      window_sent[p] = 0;
    end
    violations   = 0;
    short_aborts = 0;
    departures.delete();
    for (int q = 0; q < 2; q++) begin
      in_frame[q] = 1'b0;
      parsed[q]   = 1'b0;
      head[q].delete();
    end
  endfunction

  // ========================================================================
  // Rate history
  // ========================================================================

  function automatic int unsigned rate_at(int path, longint unsigned at);
    int unsigned rate;
    rate = segments[path][0].rate;
    foreach (segments[path][i]) if (segments[path][i].from <= at) rate = segments[path][i].rate;
    return rate;
  endfunction

  function automatic void split_at(int path, longint unsigned at);
    int position;
    foreach (segments[path][i]) if (segments[path][i].from == at) return;
    position = segments[path].size();
    while (position > 0 && segments[path][position-1].from > at) position--;
    segments[path].insert(position, '{from: at, rate: rate_at(path, at)});
  endfunction

  // The bound is the higher of the old and new rate from first to last,
  // and the new rate after last. Every later bound is replaced.
  function automatic void expect_rate(int path, longint unsigned first, longint unsigned last,
                                      int unsigned rate);
    if (path < 0 || path >= NumPaths) return;
    if (last < first) last = first;
    split_at(path, first);
    split_at(path, last);
    for (int i = segments[path].size() - 1; i >= 0; i--) begin
      if (segments[path][i].from > last) segments[path].delete(i);
      else if (segments[path][i].from == last) segments[path][i].rate = rate;
      else if (segments[path][i].from >= first && segments[path][i].rate < rate)
        segments[path][i].rate = rate;
    end
  endfunction

  // Fills the bucket up to a cycle, segment by segment, capped at DEPTH
  function automatic void advance(int path, longint unsigned to);
    longint cap;
    cap = longint'(depth[path]) * Unit;
    while (level_cycle[path] < to) begin
      longint unsigned segment_end;
      int unsigned     rate;
      rate  = segments[path][0].rate;
      segment_end = to;
      while (segments[path].size() > 1 && segments[path][1].from <= level_cycle[path]) begin
        void'(segments[path].pop_front());
        rate = segments[path][0].rate;
      end
      if (segments[path].size() > 1 && segments[path][1].from < segment_end)
        segment_end = segments[path][1].from;
      level[path] += longint'(rate) * longint'(segment_end - level_cycle[path]);
      if (level[path] > cap) level[path] = cap;
      level_cycle[path] = segment_end;
    end
  endfunction

  // ========================================================================
  // Register snoop
  // ========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        clear();
      end else if (psel && penable && pready && pwrite && !pslverr &&
                   32'(paddr) >= PathBase && 32'(paddr) < PathBase + PathSpacing * NumPaths) begin
        int          path;
        int unsigned offset;
        path   = int'((32'(paddr) - PathBase) / PathSpacing);
        offset = (32'(paddr) - PathBase) % PathSpacing & 32'hFFFC;
        case (offset)
          RatePathRate: begin
            advance(path, cycle);
            expect_rate(path, cycle, cycle, pwdata);
          end
          PathDepth: begin
            advance(path, cycle);
            depth[path]       = pwdata;
            level[path]       = longint'(pwdata) * Unit;
            window_from[path] = cycle;
            window_sent[path] = 0;
          end
          RatePathShift: if ((pwdata & 32'hF) != 0) law_used[path] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ========================================================================
  // Departures
  // ========================================================================

  // A departure of every kind is charged at its first beat once the
  // application header has arrived, two or three beats later. The frames of
  // cycles t1 and t2 lie in a window of t2 - t1 + 1 cycles, so the bucket
  // may fall by the rate of the charge cycle below zero. The window of a
  // violation starts at the first frame after the bucket was last full. The
  // level is kept after a violation, so each later frame is checked against
  // the longest window that ends with it.
  function automatic void charge(int port);
    int          l2;
    int          ip;
    int          app;
    int unsigned ether;
    int unsigned length;
    int unsigned word;
    int unsigned rate;
    longint      excess;
    path_departure_t entry;
    l2    = 14;
    ether = 32'({head[port][12], head[port][13]});
    if (ether == 32'h8100) begin
      l2    = 18;
      ether = 32'({head[port][16], head[port][17]});
    end
    if (ether == 32'h0800) begin
      ip     = 20;
      length = 32'(l2) + 32'({head[port][l2+2], head[port][l2+3]});
    end else if (ether == 32'h86DD) begin
      ip     = 40;
      length = 32'(l2) + 40 + 32'({head[port][l2+4], head[port][l2+5]});
    end else begin
      parsed[port] = 1'b1;
      tb_defer($sformatf("path monitor: frame on port %0d at cycle %0d has EtherType 0x%04h",
                         port, start[port], ether));
      return;
    end
    app = l2 + ip + 8;
    if (head[port].size() < app + 8) return;
    parsed[port]      = 1'b1;
    word              = 32'({head[port][app+2], head[port][app+3]});
    entry.cycle       = start[port];
    entry.port        = port;
    entry.frame_type  = 32'(head[port][app]) >> 4;
    entry.flags       = 32'(head[port][app]) & 32'hF;
    entry.stream      = int'(word >> 9);
    entry.path        = int'((word >> 4) & 32'h1F);
    entry.seq         = {head[port][app+4], head[port][app+5], head[port][app+6], head[port][app+7]};
    entry.length      = length;
    departures.push_back(entry);
    if (entry.path >= NumPaths) begin
      tb_defer($sformatf("path monitor: frame on port %0d at cycle %0d names path %0d", port,
                         start[port], entry.path));
      return;
    end

    advance(entry.path, start[port]);
    if (level[entry.path] == longint'(depth[entry.path]) * Unit) begin
      window_from[entry.path] = start[port];
      window_sent[entry.path] = 0;
    end
    level[entry.path] -= longint'(length) * Unit;
    window_sent[entry.path] += 64'(length);
    charged[entry.path] += 64'(length);
    frames[entry.path]++;
    if (level[entry.path] < lowest[entry.path]) lowest[entry.path] = level[entry.path];
    rate   = rate_at(entry.path, start[port]);
    excess = -level[entry.path] - longint'(rate);
    if (trace)
      $display("TRACE path %0d path %0d port %0d stream %0d type %0d flags %0h seq %0d length %0d level %.1f",
               start[port], entry.path, port, entry.stream, entry.frame_type, entry.flags,
               entry.seq, length, real'(level[entry.path]) / real'(Unit));
    if (excess > 0) begin
      violations++;
      if (violations <= 5)
        $display("NOTE %s: path monitor: path %0d sends %0d bytes in cycles %0d to %0d, %.1f bytes over DEPTH %0d + RATE 0x%08h x %0d",
                 current_test, entry.path, window_sent[entry.path], window_from[entry.path],
                 start[port], real'(excess) / real'(Unit), depth[entry.path], rate,
                 start[port] - window_from[entry.path] + 1);
      tb_defer($sformatf(
               "path monitor: path %0d over DEPTH + RATE x W by %.1f bytes, %0d bytes in cycles %0d to %0d",
               entry.path, real'(excess) / real'(Unit), window_sent[entry.path],
               window_from[entry.path], start[port]));
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int q = 0; q < 2; q++) begin
        if (!(tvalid[q] && tready[q])) continue;
        if (!in_frame[q]) begin
          head[q].delete();
          parsed[q] = 1'b0;
          start[q]  = cycle;
        end
        for (int i = 0; i < 32; i++)
          if (tkeep[q][i] && head[q].size() < HeaderBytes) head[q].push_back(tdata[q][8*i+:8]);
        if (!parsed[q] && head[q].size() >= 18) charge(q);

        // An abort that ends before its application header names no path.
        // It is counted and left out, and any other such frame fails.
        if (tlast[q] && !parsed[q] && tuser[q]) short_aborts++;
        else if (tlast[q] && !parsed[q])
          tb_defer($sformatf("path monitor: frame on port %0d at cycle %0d ends after %0d bytes, before its application header",
                             q, start[q], head[q].size()));
        in_frame[q] = !tlast[q];
      end
    end
  end

  // ========================================================================
  // Summary
  // ========================================================================

  function automatic void print_summary();
    if (short_aborts != 0)
      $display("NOTE %s: path monitor: %0d aborted frames ended before their application header and were not charged",
               current_test, short_aborts);
    for (int p = 0; p < NumPaths; p++) begin
      if (frames[p] == 0) continue;
      $display("NOTE %s: path monitor: path %0d, %0d frames, %0d bytes, lowest level %.1f bytes, DEPTH %0d, rate law %s",
               current_test, p, frames[p], charged[p],
               real'(lowest[p]) / real'(Unit), depth[p],
               law_used[p] ? "used" : "not used");
    end
  endfunction

  final print_summary();

endmodule
