// ==========================================================================
// jsn_retx_context.sv : context register, context and next-sequence RAMs
// ==========================================================================

module jsn_retx_context
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Load of another stream, read in L1, register written in L2
    input  logic                    load_i,
    input  logic [StreamIndexW-1:0] load_stream_i,
    input  logic                    load_step_i,
    output logic                    reg_valid_o,
    output logic [StreamIndexW-1:0] reg_stream_o,
    // Load of the next report's stream into the shadow register, and its swap
    input  logic                    prefetch_i,
    input  logic [StreamIndexW-1:0] prefetch_stream_i,
    input  logic                    swap_i,
    output logic                    shadow_valid_o,
    output logic [StreamIndexW-1:0] shadow_stream_o,
    output logic                    prefetch_busy_o,
    output logic [StreamIndexW-1:0] prefetch_stream_o,
    // Update of the register
    input  logic                    upd_reset_i,
    input  logic [        SeqW-1:0] upd_reset_value_i,
    input  logic                    upd_base_i,
    input  logic [        SeqW-1:0] upd_base_value_i,
    input  logic                    upd_ack_i,
    input  logic [        SeqW-1:0] upd_ack_value_i,
    input  logic [       Words-1:0] upd_valid_clear_i,
    input  logic [       Words-1:0] upd_valid_set_i,
    input  logic [       Words-1:0] upd_pend_clear_i,
    input  logic [       Words-1:0] upd_pend_set_i,
    input  logic [       Words-1:0] upd_closed_clear_i,
    input  logic [       Words-1:0] upd_closed_set_i,
    input  logic [     Records-1:0] upd_busy_clear_i,
    input  logic [     Records-1:0] upd_busy_set_i,
    input  logic                    upd_wait_set_i,
    input  logic [     WindowW-1:0] upd_wait_index_i,
    // Context in the register
    output logic [        SeqW-1:0] op_ack_o,
    output logic [        SeqW-1:0] op_base_o,
    output logic [        SeqW-1:0] op_next_o,
    output logic [       Words-1:0] op_valid_o,
    output logic [       Words-1:0] op_pend_hint_o,
    output logic [       Words-1:0] op_closed_hint_o,
    output logic [     Records-1:0] op_busy_o,
    output logic [     WindowW-1:0] op_wait_index_o,
    // ACK point or base changed, with the new pair
    output logic                    pair_change_o,
    output logic [        SeqW-1:0] pair_ack_o,
    output logic [        SeqW-1:0] pair_base_o,
    // Data grants
    input  logic                    grant_valid_i,
    input  logic [StreamIndexW-1:0] grant_stream_i,
    input  logic [        SeqW-1:0] grant_seq_i,
    // Summary flops
    output logic [     Streams-1:0] pending_o,
    output logic [     Streams-1:0] record_full_o,
    output logic [     Streams-1:0] open_o,
    // RAM enables and registered writes, for activity
    output logic                    ram_enable_o,
    output logic                    busy_o
);

  typedef struct packed {
    logic [SeqW-1:0]    ack;
    logic [SeqW-1:0]    base;
    logic [Words-1:0]   valid;
    logic [Words-1:0]   pend_hint;
    logic [Words-1:0]   closed_hint;
    logic [Records-1:0] busy;
    logic [WindowW-1:0] wait_index;
  } context_t;

  localparam int unsigned ContextW = $bits(context_t);

  // ========================================================================
  // Declarations
  // ========================================================================

  // Register
  logic reg_valid_q;
  logic reg_changed_q;
  logic [StreamIndexW-1:0] reg_stream_q;
  context_t reg_q;
  logic [SeqW-1:0] reg_next_q;
  context_t reg_next;
  logic reg_update;
  logic reg_grant;

  // Context RAM
  logic ctx_wr_en;
  logic ctx_rd_en;
  context_t ctx_rd_data;
  logic [Streams-1:0] ctx_written_q;
  logic fetch;
  logic [StreamIndexW-1:0] fetch_stream;
  logic [StreamIndexW-1:0] fetch_stream_q;
  logic prefetch_q;
  context_t fill_context;

  // Shadow register
  logic shadow_valid_q;
  logic [StreamIndexW-1:0] shadow_stream_q;
  context_t shadow_q;
  logic [SeqW-1:0] shadow_next_q;
  logic shadow_grant;

  // Next sequence number RAM
  logic grant_q;
  logic [StreamIndexW-1:0] grant_stream_q;
  logic [SeqW-1:0] grant_next_q;
  logic next_wr_en;
  logic [StreamIndexW-1:0] next_wr_addr;
  logic [SeqW-1:0] next_wr_data;
  logic next_collide;
  logic next_rd_en;
  logic [SeqW-1:0] next_rd_data;
  logic [Streams-1:0] next_written_q;
  logic forward_q;
  logic [SeqW-1:0] forward_next_q;
  logic [SeqW-1:0] fill_next;

  // Summary flops
  logic [Streams-1:0] pending_q;
  logic [Streams-1:0] full_q;
  logic [Streams-1:0] open_q;

  // ========================================================================
  // Register update
  // ========================================================================

  assign op_ack_o         = reg_q.ack;
  assign op_base_o        = reg_q.base;
  assign op_next_o        = reg_next_q;
  assign op_valid_o       = reg_q.valid;
  assign op_pend_hint_o   = reg_q.pend_hint;
  assign op_closed_hint_o = reg_q.closed_hint;
  assign op_busy_o        = reg_q.busy;
  assign op_wait_index_o  = reg_q.wait_index;
  assign reg_valid_o      = reg_valid_q;
  assign reg_stream_o     = reg_stream_q;

  always_comb begin
    reg_next             = reg_q;
    reg_next.valid       = (reg_q.valid & ~upd_valid_clear_i) | upd_valid_set_i;
    reg_next.pend_hint   = (reg_q.pend_hint & ~upd_pend_clear_i) | upd_pend_set_i;
    reg_next.closed_hint = (reg_q.closed_hint & ~upd_closed_clear_i) | upd_closed_set_i;
    reg_next.busy        = (reg_q.busy & ~upd_busy_clear_i) | upd_busy_set_i;
    if (upd_base_i) reg_next.base = upd_base_value_i;
    if (upd_ack_i) reg_next.ack = upd_ack_value_i;
    if (upd_wait_set_i) reg_next.wait_index = upd_wait_index_i;
    if (upd_reset_i) begin
      reg_next     = '0;
      reg_next.ack  = upd_reset_value_i;
      reg_next.base = upd_reset_value_i;
    end
  end

  assign reg_update = reg_valid_q && !load_step_i && (upd_reset_i || upd_base_i || upd_ack_i ||
      (upd_valid_clear_i != '0) || (upd_valid_set_i != '0) || (upd_pend_clear_i != '0) ||
      (upd_pend_set_i != '0) || (upd_closed_clear_i != '0) || (upd_closed_set_i != '0) ||
      (upd_busy_clear_i != '0) || (upd_busy_set_i != '0) || upd_wait_set_i);

  assign pair_change_o = reg_valid_q && !load_step_i && (upd_reset_i || upd_base_i || upd_ack_i);
  assign pair_ack_o    = reg_next.ack;
  assign pair_base_o   = reg_next.base;

  assign reg_grant = grant_valid_i && reg_valid_q && (grant_stream_i == reg_stream_q);

  assign shadow_grant = grant_valid_i && shadow_valid_q && (grant_stream_i == shadow_stream_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_valid_q     <= 1'b0;
      reg_changed_q   <= 1'b0;
      reg_stream_q    <= '0;
      fetch_stream_q  <= '0;
      prefetch_q      <= 1'b0;
      shadow_valid_q  <= 1'b0;
      shadow_stream_q <= '0;
    end else begin
      if (fetch) fetch_stream_q <= fetch_stream;
      prefetch_q <= prefetch_i;
      if (load_step_i) begin
        reg_valid_q   <= 1'b1;
        reg_changed_q <= 1'b0;
        reg_stream_q  <= fetch_stream_q;
      end else if (swap_i) begin
        reg_valid_q   <= 1'b1;
        reg_changed_q <= 1'b0;
        reg_stream_q  <= shadow_stream_q;
      end else if (reg_update) begin
        reg_changed_q <= 1'b1;
      end
      if (prefetch_q) begin
        shadow_valid_q  <= 1'b1;
        shadow_stream_q <= fetch_stream_q;
      end else if (swap_i) begin
        shadow_valid_q <= 1'b0;
      end
    end
  end

  // A stream never written reads as the reset context. A stream with no
  // grant since reset or NEXT_SEQ has N equal to its ACK point. Grants of
  // this and the last cycle are not yet in the RAM and are taken here.
  always_comb begin
    fill_context = ctx_written_q[fetch_stream_q] ? ctx_rd_data : '0;
    fill_next = next_written_q[fetch_stream_q] ? next_rd_data : fill_context.ack;
    if (forward_q) fill_next = forward_next_q;
    if (grant_q && (grant_stream_q == fetch_stream_q)) fill_next = grant_next_q;
    if (grant_valid_i && (grant_stream_i == fetch_stream_q)) fill_next = grant_seq_i + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (load_step_i) begin
      reg_q      <= fill_context;
      reg_next_q <= fill_next;
    end else if (swap_i) begin
      reg_q      <= shadow_q;
      reg_next_q <= shadow_grant ? grant_seq_i + 1'b1 : shadow_next_q;
    end else begin
      if (reg_update) reg_q <= reg_next;
      if (upd_reset_i && reg_valid_q) reg_next_q <= upd_reset_value_i;
      else if (reg_grant) reg_next_q <= grant_seq_i + 1'b1;
    end
    if (prefetch_q) begin
      shadow_q      <= fill_context;
      shadow_next_q <= fill_next;
    end else if (shadow_grant) begin
      shadow_next_q <= grant_seq_i + 1'b1;
    end
  end

  assign shadow_valid_o    = shadow_valid_q;
  assign shadow_stream_o   = shadow_stream_q;
  assign prefetch_busy_o   = prefetch_q;
  assign prefetch_stream_o = fetch_stream_q;

  // ========================================================================
  // Context RAM
  // ========================================================================

  // The register is written back in L1 of the next load or in a swap, into
  // the row of its own stream, while the read port fetches the new one
  assign fetch        = load_i || prefetch_i;
  assign fetch_stream = load_i ? load_stream_i : prefetch_stream_i;
  assign ctx_wr_en    = (load_i || swap_i) && reg_valid_q && reg_changed_q;
  assign ctx_rd_en    = fetch;

  jsn_ram_1r1w #(
      .WIDTH(ContextW),
      .DEPTH(Streams)
  ) u_contexts (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(reg_stream_q),
      .wr_mask('1),
      .wr_data(reg_q),
      .rd_en  (ctx_rd_en),
      .rd_addr(fetch_stream),
      .rd_data(ctx_rd_data)
  );

  // ========================================================================
  // Next sequence number RAM
  // ========================================================================

  // Grants are written one cycle late. A load of the stream in that cycle
  // skips the read, because the macros leave a colliding read undefined,
  // and takes the value from the grant register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_q <= 1'b0;
    else grant_q <= grant_valid_i;
  end

  always_ff @(posedge clk) begin
    if (grant_valid_i) begin
      grant_stream_q <= grant_stream_i;
      grant_next_q   <= grant_seq_i + 1'b1;
    end
  end

  // A NEXT_SEQ write does not use the write port. It clears the written
  // flag, and N reads as the ACK point, which equals N until the next grant.
  assign next_wr_en = grant_q;
  assign next_wr_addr = grant_stream_q;
  assign next_wr_data = grant_next_q;
  assign next_collide = grant_q && (grant_stream_q == fetch_stream);
  assign next_rd_en = fetch && !next_collide;

  jsn_ram_1r1w #(
      .WIDTH(SeqW),
      .DEPTH(Streams)
  ) u_next (
      .clk    (clk),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_mask('1),
      .wr_data(next_wr_data),
      .rd_en  (next_rd_en),
      .rd_addr(fetch_stream),
      .rd_data(next_rd_data)
  );

  always_ff @(posedge clk) begin
    if (fetch) begin
      forward_q      <= next_collide;
      forward_next_q <= grant_next_q;
    end
  end

  // ========================================================================
  // Written flags and summary flops
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_written_q  <= '0;
      next_written_q <= '0;
      pending_q      <= '0;
      full_q         <= '0;
      open_q         <= '0;
    end else begin
      if (ctx_wr_en) ctx_written_q[reg_stream_q] <= 1'b1;
      if (next_wr_en) next_written_q[next_wr_addr] <= 1'b1;
      if (upd_reset_i && reg_valid_q) next_written_q[reg_stream_q] <= 1'b0;
      if (reg_update) begin
        pending_q[reg_stream_q] <= ((reg_next.pend_hint & reg_next.valid) != '0);
        full_q[reg_stream_q]    <= (reg_next.busy == '1);
      end

      // A grant keeps the stream open against an ACK point of the same cycle
      if (upd_reset_i && reg_valid_q) open_q[reg_stream_q] <= 1'b0;
      else if (upd_ack_i && reg_valid_q && !reg_grant) open_q[reg_stream_q] <=
          (upd_ack_value_i != reg_next_q);
      if (grant_valid_i) open_q[grant_stream_i] <= 1'b1;
    end
  end

  assign pending_o     = pending_q;
  assign record_full_o = full_q;
  assign open_o        = open_q;

  assign ram_enable_o  = ctx_wr_en || ctx_rd_en || next_wr_en || next_rd_en;
  assign busy_o        = grant_q || load_step_i || prefetch_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_load_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_i |-> !(reg_valid_q && (reg_stream_q == load_stream_i)))
  else $error("jsn_retx_context: load of the stream in the register");

  a_prefetch_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prefetch_i |-> !load_i && !(reg_valid_q && (reg_stream_q == prefetch_stream_i)) &&
                   !(shadow_valid_q && (shadow_stream_q == prefetch_stream_i)) && !prefetch_q)
  else $error("jsn_retx_context: prefetch of a stream already held");

  a_shadow_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   shadow_valid_q && reg_valid_q |-> (shadow_stream_q != reg_stream_q))
  else $error("jsn_retx_context: one stream in both registers");

  a_swap_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_i |-> shadow_valid_q && !load_i && !load_step_i && !prefetch_q)
  else $error("jsn_retx_context: swap without a filled shadow register");

  a_load_step :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |=> load_step_i)
  else $error("jsn_retx_context: load read without its register step");

  a_update_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (upd_reset_i || upd_base_i || upd_ack_i || upd_wait_set_i ||
                    (upd_busy_set_i != '0) || (upd_valid_set_i != '0)) |->
                   reg_valid_q && !load_step_i && !load_i && !swap_i)
  else $error("jsn_retx_context: update without a loaded context");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
