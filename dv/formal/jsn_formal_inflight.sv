// ==========================================================================
// jsn_formal_inflight.sv : reads in flight keep their slot owned
// ==========================================================================

module jsn_formal_inflight
  import jsn_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                reserve_i,
    input logic                free_o,
    input logic [ReadTagW-1:0] free_tag_o,
    input logic                settle_i,
    input logic                settle_keep_i,
    input logic [ReadTagW-1:0] settle_tag_i,
    input logic [ StreamW-1:0] settle_stream_i,
    input logic [   SlotW-1:0] settle_slot_i,
    input logic                clear_i,
    input logic [ReadTagW-1:0] clear_tag_i,
    input logic [ StreamW-1:0] search_stream_i,
    input logic [   SlotW-1:0] search_slot_i,
    input logic                hit_o,
    input logic [ReadTagW-1:0] hit_tag_o
);

  // ========================================================================
  // Tracked tag
  // ========================================================================

  // The proof follows one tag picked by the solver. In simulation the
  // tracked tag is the next one handed out whenever none is tracked.
  logic [ReadTagW-1:0] tag;
  logic                reserved_q;
  logic                registered_q;
  logic [ StreamW-1:0] stream_q;
  logic [   SlotW-1:0] slot_q;
  logic                reserve_hit;
  logic                settle_hit;
  logic                clear_hit;
  logic                search_match;

`ifdef FORMAL
  assign tag = ReadTagW'(u_free.any_const % NUM_ENTRIES);
`else
  logic [ReadTagW-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (reserve_hit) tag_q <= free_tag_o;
  end

  assign tag = (reserved_q || registered_q) ? tag_q : free_tag_o;
`endif

  assign reserve_hit = reserve_i && (free_tag_o == tag);
  assign settle_hit = settle_i && (settle_tag_i == tag);
  assign clear_hit = clear_i && (clear_tag_i == tag);
  assign search_match = registered_q && (search_stream_i == stream_q) &&
      (search_slot_i == slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q   <= 1'b0;
      registered_q <= 1'b0;
    end else begin
      if (reserve_hit) reserved_q <= 1'b1;
      if (settle_hit) begin
        reserved_q <= 1'b0;
        if (settle_keep_i) registered_q <= 1'b1;
      end
      if (clear_hit) registered_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (settle_hit && settle_keep_i) begin
      stream_q <= settle_stream_i;
      slot_q   <= settle_slot_i;
    end
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // A registered read is found by every search of its stream and slot, a
  // tag is not handed out again before its read done, and the tag found
  // belongs to a read of that slot.

`ifdef FORMAL
  logic init = 1'b1;
  logic cleared_q;
  always_ff @(posedge clk) begin
    init      <= 1'b0;
    cleared_q <= clear_hit;
  end

  always_comb begin
    if (rst_n && !init) begin
      p_search_hit : assert (!(search_match && !hit_o));
      p_no_reuse : assert (!(reserve_hit && (reserved_q || registered_q)));
      p_hit_owned : assert (!(hit_o && (hit_tag_o == tag) && !search_match));
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      c_search_hit : cover (search_match && hit_o && (hit_tag_o == tag));
      c_reuse : cover (reserve_hit && cleared_q);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_search_hit :
  assert property (@(posedge clk) disable iff (!rst_n) search_match |-> hit_o)
  else $error("jsn_formal_inflight: read of tag %0d in flight not found", tag);

  a_formal_no_reuse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reserved_q || registered_q |-> !reserve_hit)
  else $error("jsn_formal_inflight: tag %0d handed out while in use", tag);

  a_formal_hit_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hit_o && (hit_tag_o == tag) |-> search_match)
  else $error("jsn_formal_inflight: search hit tag %0d of another slot", tag);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_bufmgr_inflight jsn_formal_inflight #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_formal_inflight (
    .clk            (clk),
    .rst_n          (rst_n),
    .reserve_i      (reserve_i),
    .free_o         (free_o),
    .free_tag_o     (free_tag_o),
    .settle_i       (settle_i),
    .settle_keep_i  (settle_keep_i),
    .settle_tag_i   (settle_tag_i),
    .settle_stream_i(settle_stream_i),
    .settle_slot_i  (settle_slot_i),
    .clear_i        (clear_i),
    .clear_tag_i    (clear_tag_i),
    .search_stream_i(search_stream_i),
    .search_slot_i  (search_slot_i),
    .hit_o          (hit_o),
    .hit_tag_o      (hit_tag_o)
);
