// ==========================================================================
// jsn_bufmgr_inflight.sv : table of packet reads in flight
// ==========================================================================

module jsn_bufmgr_inflight
  import jsn_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    // Reservation at issue
    input  logic                reserve_i,
    output logic                free_o,
    output logic [ReadTagW-1:0] free_tag_o,
    // Registration or release in stage 3
    input  logic                settle_i,
    input  logic                settle_keep_i,
    input  logic [ReadTagW-1:0] settle_tag_i,
    input  logic [ StreamW-1:0] settle_stream_i,
    input  logic [   SlotW-1:0] settle_slot_i,
    // Read done
    input  logic                clear_i,
    input  logic [ReadTagW-1:0] clear_tag_i,
    // Search by the alloc in stage 2
    input  logic [ StreamW-1:0] search_stream_i,
    input  logic [   SlotW-1:0] search_slot_i,
    output logic                hit_o,
    output logic [ReadTagW-1:0] hit_tag_o
);

  localparam int unsigned Entries = NUM_ENTRIES;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] reserved_q;
  logic [StreamW-1:0] stream_q   [Entries];
  logic [  SlotW-1:0] slot_q     [Entries];
  logic [Entries-1:0] hit;

  // ========================================================================
  // Free entry
  // ========================================================================

  always_comb begin
    free_o     = 1'b0;
    free_tag_o = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry] && !reserved_q[entry]) begin
        free_o     = 1'b1;
        free_tag_o = ReadTagW'(entry);
      end
    end
  end

  // ========================================================================
  // Entries
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      reserved_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (reserve_i && (free_tag_o == ReadTagW'(entry))) reserved_q[entry] <= 1'b1;
        if (settle_i && (settle_tag_i == ReadTagW'(entry))) begin
          reserved_q[entry] <= 1'b0;
          if (settle_keep_i) valid_q[entry] <= 1'b1;
        end
        if (clear_i && (clear_tag_i == ReadTagW'(entry))) valid_q[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (settle_i && settle_keep_i && (settle_tag_i == ReadTagW'(entry))) begin
        stream_q[entry] <= settle_stream_i;
        slot_q[entry]   <= settle_slot_i;
      end
    end
  end

  // ========================================================================
  // Parallel search
  // ========================================================================

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      hit[entry] = valid_q[entry] && (stream_q[entry] == search_stream_i) &&
          (slot_q[entry] == search_slot_i);
    end
  end

  assign hit_o = |hit;

  always_comb begin
    hit_tag_o = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (hit[entry]) hit_tag_o = ReadTagW'(entry);
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1;

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_i |-> free_o)
  else $error("jsn_bufmgr_inflight: reservation with the table full");

  a_settle_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   settle_i |-> (32'(settle_tag_i) < Entries) && reserved_q[settle_tag_i[IndexW-1:0]])
  else $error("jsn_bufmgr_inflight: tag %0d settled without a reservation", settle_tag_i);

  a_no_double_register :
  assert property (@(posedge clk) disable iff (!rst_n)
                   settle_i && settle_keep_i |-> !valid_q[settle_tag_i[IndexW-1:0]])
  else $error("jsn_bufmgr_inflight: tag %0d registered twice", settle_tag_i);

  a_clear_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_i |-> (32'(clear_tag_i) < Entries) && valid_q[clear_tag_i[IndexW-1:0]])
  else $error("jsn_bufmgr_inflight: read done for tag %0d with no read in flight", clear_tag_i);

  a_reserved_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (reserved_q & valid_q) == '0)
  else $error("jsn_bufmgr_inflight: entry both reserved and valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
