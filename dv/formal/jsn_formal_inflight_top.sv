// ==========================================================================
// jsn_formal_inflight_top.sv : read table proof environment
// ==========================================================================

module jsn_formal_inflight_top
  import jsn_pkg::*;
(
    input logic                clk,
    input logic                reserve,
    input logic                settle,
    input logic                settle_keep,
    input logic [ReadTagW-1:0] settle_tag,
    input logic [ StreamW-1:0] settle_stream,
    input logic [   SlotW-1:0] settle_slot,
    input logic                clear,
    input logic [ReadTagW-1:0] clear_tag,
    input logic [ StreamW-1:0] search_stream,
    input logic [   SlotW-1:0] search_slot,
    input logic [        15:0] free_seq,
    input logic [        31:0] free_const
);
  localparam int unsigned Entries = 8;

  logic                rst_n;
  logic                init;
  logic                free;
  logic [ReadTagW-1:0] free_tag;
  logic                hit;
  logic [ReadTagW-1:0] hit_tag;
  logic [ Entries-1:0] reserved_q;
  logic [ Entries-1:0] valid_q;

  jsn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init (init)
  );

  jsn_formal_free u_free (
      .clk      (clk),
      .init     (init),
      .seq_i    (free_seq),
      .const_i  (free_const),
      .any_seq  (),
      .any_const()
  );

  // The buffer manager reserves only with an entry free and settles only
  // reserved tags, and the read engine returns a read done only for a read
  // registered and not yet done.
  always_ff @(posedge clk) begin
    if (init) begin
      reserved_q <= '0;
      valid_q    <= '0;
    end else begin
      if (reserve) reserved_q[free_tag[2:0]] <= 1'b1;
      if (settle) begin
        reserved_q[settle_tag[2:0]] <= 1'b0;
        if (settle_keep) valid_q[settle_tag[2:0]] <= 1'b1;
      end
      if (clear) valid_q[clear_tag[2:0]] <= 1'b0;
    end
  end

  always_comb begin
    if (!init) begin
      assume (!reserve || free);
      assume (!settle || ((32'(settle_tag) < Entries) && reserved_q[settle_tag[2:0]]));
      assume (!clear || ((32'(clear_tag) < Entries) && valid_q[clear_tag[2:0]]));
    end
  end

  jsn_bufmgr_inflight #(
      .NUM_ENTRIES(Entries)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve_i      (reserve),
      .free_o         (free),
      .free_tag_o     (free_tag),
      .settle_i       (settle),
      .settle_keep_i  (settle_keep),
      .settle_tag_i   (settle_tag),
      .settle_stream_i(settle_stream),
      .settle_slot_i  (settle_slot),
      .clear_i        (clear),
      .clear_tag_i    (clear_tag),
      .search_stream_i(search_stream),
      .search_slot_i  (search_slot),
      .hit_o          (hit),
      .hit_tag_o      (hit_tag)
  );
endmodule
