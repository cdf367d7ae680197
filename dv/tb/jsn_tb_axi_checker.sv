// ==========================================================================
// jsn_tb_axi_checker.sv : AXI4 protocol checker for the DRAM port
// ==========================================================================

module jsn_tb_axi_checker
  import jsn_tlm_pkg::*;
(
    input logic        clk,
    input logic        por_n,
    input logic [63:0] cycle,

    input logic [  3:0] awid,
    input logic [ 39:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         awvalid,
    input logic         awready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  3:0] bid,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready,

    input logic [  3:0] arid,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] rid,
    input logic [511:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready,

    // The memory model marks the responses it sends with nothing
    // outstanding on purpose, to test the block's stray counters.
    input logic b_injected,
    input logic r_injected
);

  // ========================================================================
  // Scoreboards
  // ========================================================================

  int unsigned aw_beats    [$];
  logic [3:0]  aw_ids      [$];
  int unsigned w_bursts    [$];
  int unsigned w_count;
  int unsigned b_due       [16];
  int unsigned r_due       [16][$];
  int unsigned r_count     [16];
  int unsigned injected_b;
  int unsigned injected_r;
  int unsigned write_bursts;
  int unsigned read_bursts;

  function automatic void clear();
    aw_beats.delete();
    aw_ids.delete();
    w_bursts.delete();
    w_count = 0;
    foreach (b_due[i]) begin
      b_due[i] = 0;
      r_due[i].delete();
      r_count[i] = 0;
    end
  endfunction

  initial begin
    clear();
    injected_b   = 0;
    injected_r   = 0;
    write_bursts = 0;
    read_bursts  = 0;
  end

  function automatic void violation(string text);
    tb_fail($sformatf("AXI %s, cycle %0d", text, cycle));
  endfunction

  // An AW and its W beats pair up in order, whichever comes first
  function automatic void pair_writes();
    while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
      int unsigned due;
      int unsigned sent;
      logic [3:0]  id;
      due  = aw_beats.pop_front();
      sent = w_bursts.pop_front();
      id   = aw_ids.pop_front();
      if (sent != due) violation($sformatf("write burst %0d: %0d W beats for AWLEN %0d", write_bursts,
                                           sent, due - 1));
      b_due[id]++;
      write_bursts++;
    end
  endfunction

  // Responses and read beats are taken before the requests of the same
  // edge, because neither may arrive with its request.
  initial begin
    forever begin
      @(posedge clk);
      if (!por_n) begin
        clear();
        continue;
      end

      // write response
      if (bvalid && bready) begin
        if (b_injected) injected_b++;
        else if (b_due[bid] == 0)
          violation($sformatf("B on ID %0d with no write burst outstanding", bid));
        else b_due[bid]--;
      end

      // write data against its burst, once the AW is known
      if (wvalid && wready) begin
        w_count++;
        if (aw_beats.size() > w_bursts.size()) begin
          int unsigned due;
          due = aw_beats[w_bursts.size()];
          if (wlast && w_count < due)
            violation($sformatf("WLAST on beat %0d of a %0d-beat burst", w_count, due));
          if (!wlast && w_count >= due)
            violation($sformatf("no WLAST on beat %0d of a %0d-beat burst", w_count, due));
        end
        if (wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      if (awvalid && awready) begin
        aw_beats.push_back(int'(awlen) + 1);
        aw_ids.push_back(awid);
      end
      pair_writes();

      // read data
      if (rvalid && rready) begin
        if (r_injected) begin
          injected_r++;
        end else if (r_due[rid].size() == 0) begin
          violation($sformatf("R beat on ID %0d with no read burst outstanding", rid));
        end else begin
          r_count[rid]++;
          if (rlast != (r_count[rid] == r_due[rid][0]))
            violation($sformatf("RLAST %0b on beat %0d of a %0d-beat read burst on ID %0d", rlast,
                                r_count[rid], r_due[rid][0], rid));
          if (rlast) begin
            void'(r_due[rid].pop_front());
            r_count[rid] = 0;
          end
        end
      end
      if (arvalid && arready) begin
        r_due[arid].push_back(int'(arlen) + 1);
        read_bursts++;
      end
    end
  end

  // ========================================================================
  // Handshake assertions
  // ========================================================================

  // These hold through an engine reset, because the port guard finishes
  // every transfer presented before it. Only por_n may drop a VALID.
`ifndef SYNTHESIS
  aw_held :
  assert property (@(posedge clk) disable iff (!por_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
  else violation("AWVALID dropped or AW changed before AWREADY");

  w_held :
  assert property (@(posedge clk) disable iff (!por_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else violation("WVALID dropped or W beat changed before WREADY");

  b_held :
  assert property (@(posedge clk) disable iff (!por_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp, b_injected}))
  else violation("BVALID dropped or B changed before BREADY (memory model)");

  ar_held :
  assert property (@(posedge clk) disable iff (!por_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
  else violation("ARVALID dropped or AR changed before ARREADY");

  r_held :
  assert property (@(posedge clk) disable iff (!por_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast, r_injected}))
  else violation("RVALID dropped or R beat changed before RREADY (memory model)");

  master_quiet :
  assert property (@(posedge clk) !por_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else tb_defer($sformatf("AXI valid or ready output high while por_n is low, cycle %0d", cycle));
`endif

endmodule
