// ==========================================================================
// jsn_framer_parity.sv : parity feed and parity frame source
// ==========================================================================

module jsn_framer_parity
  import jsn_pkg::*;
  import jsn_parity_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      frame_desc_t  = jsn_pkg::frame_desc_t,
    parameter type      egress_beat_t = jsn_pkg::egress_beat_t,
    parameter type      parity_done_t = jsn_pkg::parity_done_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                    fd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read and DRAM fields of the descriptor
    input  frame_desc_t             fd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    fd_taken_i,
    output logic                    fd_usable_o,
    output logic        [ LenW-1:0] fd_length_o,
    output logic        [CsumW-1:0] fd_csum_o,

    input logic take_i,
    input logic take_data_i,
    input logic take_slot_i,
    input logic start_i,

    output logic start_ok_o,

    input logic         beat_fire_i,
    input egress_beat_t beat_i,

    output logic         src_valid_o,
    input  logic         src_ready_i,
    output egress_beat_t src_beat_o,
    output logic         sending_o,

    input logic tlast_fire_i,

    output logic in_group_o,
    output logic slot_o,

    output logic         parity_done_valid_o,
    output parity_done_t parity_done_o,
    output count_pulse_t count_o,
    output logic         busy_o
);

  localparam int unsigned NumCtx = Cfg.num_parity_ctx;
  localparam int unsigned CtxIndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned MetaLanes = ParityMetaBytes;
  localparam int unsigned AccDepth = 4;

  typedef struct packed {
    logic        clear;
    parity_acc_t acc;
  } acc_entry_t;

  function automatic logic [LenW-1:0] headers_length(input logic ip_version, input logic vlan);
    unique case ({
      ip_version, vlan
    })
      2'b00:   return LenW'(74);
      2'b01:   return LenW'(78);
      2'b10:   return LenW'(94);
      default: return LenW'(98);
    endcase
  endfunction

  // ========================================================================
  // Parity frame preparation
  // ========================================================================

  logic                       prep_done_q;
  logic                       prep_wait_q;
  logic                       prep_poisoned_q;
  logic           [ LenW-1:0] prep_length_q;
  logic           [CsumW-1:0] prep_csum_q;
  logic                       poison_q        [NumCtx];
  logic                       feeding_q;
  logic                       acc_empty;
  logic                       fd_parity;
  logic                       prep_need;
  logic                       prep_poisoned;
  logic                       rd_req_valid;
  logic                       rd_req_ready;
  parity_rd_req_t             rd_req;
  logic           [CsumW-1:0] row_csum;
  logic           [ LenW-1:0] row_length;

  // A row is read only once every member beat ahead of it has been
  // accumulated, which the data order guarantees when the feed is idle
  assign fd_parity     = fd_valid_i && (fd_i.frame.kind == KindParity);
  assign prep_need     = fd_parity && !prep_done_q && !prep_wait_q && !feeding_q && acc_empty;
  assign prep_poisoned = poison_q[CtxIndexW'(fd_i.frame.group_ctx)];
  assign rd_req_valid  = prep_need && !prep_poisoned;
  assign rd_req.ctx    = fd_i.frame.group_ctx;
  assign rd_req.row    = ParityRowW'(fd_i.frame.group_index - GroupIndexW'(fd_i.frame.group_k));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_done_q     <= 1'b0;
      prep_wait_q     <= 1'b0;
      prep_poisoned_q <= 1'b0;
    end else begin
      if (fd_taken_i && fd_parity) begin
        prep_done_q <= 1'b0;
      end else if (prep_wait_q) begin
        prep_done_q <= 1'b1;
      end else if (prep_need && prep_poisoned) begin
        prep_done_q <= 1'b1;
      end
      prep_wait_q <= rd_req_valid && rd_req_ready;
      if (prep_need) prep_poisoned_q <= prep_poisoned;
    end
  end

  // Row length and checksum are held by the readout from the cycle after the
  // request is taken
  always_ff @(posedge clk) begin
    if (prep_wait_q) begin
      prep_length_q <= LenW'(ParityMetaBytes) + row_length;
      prep_csum_q   <= row_csum;
    end else if (prep_need && prep_poisoned) begin
      prep_length_q <= LenW'(ParityMetaBytes);
      prep_csum_q   <= '0;
    end
  end

  assign fd_usable_o = !fd_parity || prep_done_q;
  assign fd_length_o = prep_length_q;
  assign fd_csum_o   = prep_csum_q;

  // ========================================================================
  // Held header and frame being sent
  // ========================================================================

  logic                   held_member_q;
  logic                   held_parity_q;
  logic                   held_poisoned_q;
  logic [       CtxW-1:0] held_ctx_q;
  logic [GroupIndexW-1:0] held_index_q;
  logic [         KW-1:0] held_k_q;
  logic [         RW-1:0] held_r_q;
  logic                   held_last_q;
  logic                   held_slot_q;
  logic [    StreamW-1:0] held_stream_q;
  logic [       LenW-1:0] held_wire_q;
  logic [ParityMetaW-1:0] held_meta_q;
  logic [ParityMetaW-1:0] take_meta;
  logic                   take_member;
  logic                   take_parity;
  logic [       LenW-1:0] take_wire;

  assign take_member = take_data_i && (fd_i.frame.kind == KindData) && (fd_i.frame.group_r != '0);
  assign take_parity = take_data_i && (fd_i.frame.kind == KindParity);

  // Bytes on the wire, headers only for a poisoned group
  assign take_wire = headers_length(
      fd_i.frame.mode.ip_version, fd_i.frame.mode.vlan
  ) + (prep_poisoned_q ? '0 : prep_length_q);

  // Metadata block, big-endian fields, byte n in bits 8n+7:8n
  always_comb begin
    logic [ParityMetaBytes-1:0][7:0] block;
    logic [15:0] length;
    length = 16'(fd_i.length);
    for (int i = 0; i < 4; i++) block[i] = fd_i.frame.seq[8*(3-i)+:8];
    for (int i = 0; i < 8; i++) block[4+i] = fd_i.sample_time[8*(7-i)+:8];
    block[12] = length[15:8];
    block[13] = length[7:0];
    block[14] = 8'(fd_i.frame.group_index);
    block[15] = {6'd0, fd_i.frame.group_last, 1'b0};
    take_meta = block;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_member_q <= 1'b0;
      held_parity_q <= 1'b0;
      held_slot_q   <= 1'b0;
    end else if (take_i) begin
      held_member_q <= take_member;
      held_parity_q <= take_parity;
      held_slot_q   <= take_slot_i;
    end
  end

  always_ff @(posedge clk) begin
    if (take_member || take_parity) begin
      held_poisoned_q <= prep_poisoned_q;
      held_ctx_q      <= fd_i.frame.group_ctx;
      held_index_q    <= fd_i.frame.group_index;
      held_k_q        <= fd_i.frame.group_k;
      held_r_q        <= fd_i.frame.group_r;
      held_last_q     <= fd_i.frame.group_last;
      held_stream_q   <= fd_i.frame.stream;
      held_wire_q     <= take_wire;
    end
    if (take_member) held_meta_q <= take_meta;
  end

  logic                   tx_member_q;
  logic                   tx_parity_q;
  logic                   tx_poisoned_q;
  logic [       CtxW-1:0] tx_ctx_q;
  logic [GroupIndexW-1:0] tx_index_q;
  logic [         KW-1:0] tx_k_q;
  logic [         RW-1:0] tx_r_q;
  logic                   tx_last_q;
  logic                   tx_slot_q;
  logic [    StreamW-1:0] tx_stream_q;
  logic [       LenW-1:0] tx_wire_q;
  logic [ParityBeatW-1:0] tx_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_member_q <= 1'b0;
      tx_parity_q <= 1'b0;
      tx_slot_q   <= 1'b0;
    end else if (start_i) begin
      tx_member_q <= held_member_q;
      tx_parity_q <= held_parity_q;
      tx_slot_q   <= held_slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_i && (held_member_q || held_parity_q)) begin
      tx_poisoned_q <= held_poisoned_q;
      tx_ctx_q      <= held_ctx_q;
      tx_index_q    <= held_index_q;
      tx_k_q        <= held_k_q;
      tx_r_q        <= held_r_q;
      tx_last_q     <= held_last_q;
      tx_stream_q   <= held_stream_q;
      tx_wire_q     <= held_wire_q;
    end
  end

  assign in_group_o = tx_member_q;
  assign slot_o     = tx_slot_q;

  // ========================================================================
  // Accumulate feed
  // ========================================================================

  logic                                meta_push;
  logic                                beat_push;
  logic                                acc_push;
  logic                                acc_room;
  acc_entry_t                          acc_in;
  logic                                acc_head_valid;
  acc_entry_t                          acc_head;
  logic                                acc_pop;
  logic       [$clog2(AccDepth+1)-1:0] acc_level;
  logic                                cleared_q;
  logic                                acc_valid;
  logic                                acc_ready;
  logic                                clear_valid;
  logic                                clear_ready;

  assign meta_push = start_i && held_member_q;
  assign beat_push = beat_fire_i && tx_member_q && feeding_q && !beat_i.aborted;
  assign acc_push  = meta_push || beat_push;

  always_comb begin
    acc_in           = '0;
    acc_in.clear     = meta_push && (held_index_q == '0);
    acc_in.acc.kind  = meta_push ? ParityMeta : ParityPayload;
    acc_in.acc.ctx   = meta_push ? held_ctx_q : tx_ctx_q;
    acc_in.acc.index = meta_push ? held_index_q : tx_index_q;
    acc_in.acc.k     = meta_push ? held_k_q : tx_k_q;
    acc_in.acc.r     = meta_push ? held_r_q : tx_r_q;
    acc_in.acc.beat  = meta_push ? '0 : tx_beat_q;
    acc_in.acc.last  = !meta_push && beat_i.last;
    acc_in.acc.data  = meta_push ? EgressDataW'(held_meta_q) : beat_i.data;
    acc_in.acc.keep  = meta_push ? EgressKeepW'({MetaLanes{1'b1}}) : beat_i.keep;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      tx_beat_q <= '0;
      for (int ctx = 0; ctx < NumCtx; ctx++) poison_q[ctx] <= 1'b0;
    end else begin
      if (meta_push) begin
        feeding_q <= 1'b1;
        tx_beat_q <= '0;
        if (held_index_q == '0) poison_q[CtxIndexW'(held_ctx_q)] <= 1'b0;
      end else if (beat_fire_i && tx_member_q && feeding_q) begin
        tx_beat_q <= tx_beat_q + 1'b1;
        if (beat_i.last) feeding_q <= 1'b0;
        if (beat_i.aborted) poison_q[CtxIndexW'(tx_ctx_q)] <= 1'b1;
      end
    end
  end

  jsn_fifo #(
      .T           (acc_entry_t),
      .DEPTH       (AccDepth),
      .FALL_THROUGH(1'b0)
  ) u_acc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acc_push),
      .in_ready (acc_room),
      .in_data  (acc_in),
      .out_valid(acc_head_valid),
      .out_ready(acc_pop),
      .out_data (acc_head),
      .level    (acc_level)
  );

  assign acc_empty   = (acc_level == '0);

  // The clear of a group's first member goes ahead of its metadata block
  assign clear_valid = acc_head_valid && acc_head.clear && !cleared_q;
  assign acc_valid   = acc_head_valid && (!acc_head.clear || cleared_q);
  assign acc_pop     = acc_valid && acc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (acc_pop) begin
      cleared_q <= 1'b0;
    end else if (clear_valid && clear_ready) begin
      cleared_q <= 1'b1;
    end
  end

  // ========================================================================
  // Encoder
  // ========================================================================

  logic         rd_beat_valid;
  logic         rd_beat_ready;
  egress_beat_t rd_beat;
  logic         encoder_active;

  jsn_parity #(
      .Cfg      (Cfg),
      .acc_t    (parity_acc_t),
      .rd_req_t (parity_rd_req_t),
      .rd_beat_t(egress_beat_t)
  ) u_parity (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_valid_i    (acc_valid),
      .acc_ready_o    (acc_ready),
      .acc_i          (acc_head.acc),
      .clear_valid_i  (clear_valid),
      .clear_ready_o  (clear_ready),
      .clear_ctx_i    (acc_head.acc.ctx),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o      (rd_beat),
      .row_csum_o     (row_csum),
      .row_length_o   (row_length),
      .active_o       (encoder_active)
  );

  // ========================================================================
  // Parity payload
  // ========================================================================

  // The row's metadata beat holds 16 bytes, so every payload beat of the
  // row is sent 16 bytes later and the last may spill into a flush beat
  typedef enum logic [1:0] {
    ShiftMeta,
    ShiftBody,
    ShiftFlush
  } shift_e;

  shift_e                            state_q;
  logic         [MetaLanes-1:0][7:0] carry_q;
  logic         [MetaLanes-1:0]      carry_keep_q;
  logic                              abort_sent_q;
  logic                              shift_valid;
  egress_beat_t                      shift_beat;
  logic                              shift_pop;
  logic                              meta_take;

  always_comb begin
    shift_beat    = '0;
    shift_valid   = 1'b0;
    meta_take     = 1'b0;
    rd_beat_ready = 1'b0;
    unique case (state_q)
      ShiftMeta: begin
        if (rd_beat.last) begin
          shift_valid   = rd_beat_valid;
          shift_beat    = rd_beat;
          rd_beat_ready = src_ready_i && tx_parity_q && !tx_poisoned_q;
        end else begin
          meta_take     = rd_beat_valid;
          rd_beat_ready = 1'b1;
        end
      end
      ShiftBody: begin
        shift_valid                               = rd_beat_valid;
        shift_beat.data[0+:ParityMetaW]           = carry_q;
        shift_beat.data[ParityMetaW+:ParityMetaW] = rd_beat.data[0+:ParityMetaW];
        shift_beat.keep                           = {rd_beat.keep[0+:MetaLanes], carry_keep_q};
        shift_beat.last                           = rd_beat.last && !rd_beat.keep[MetaLanes];
        rd_beat_ready                             = src_ready_i && tx_parity_q && !tx_poisoned_q;
      end
      default: begin
        shift_valid                     = 1'b1;
        shift_beat.data[0+:ParityMetaW] = carry_q;
        shift_beat.keep                 = EgressKeepW'(carry_keep_q);
        shift_beat.last                 = 1'b1;
      end
    endcase
  end

  assign shift_pop = rd_beat_valid && rd_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ShiftMeta;
    end else begin
      unique case (state_q)
        ShiftMeta: if (meta_take) state_q <= ShiftBody;
        ShiftBody:
        if (shift_pop && rd_beat.last) state_q <= rd_beat.keep[MetaLanes] ? ShiftFlush : ShiftMeta;
        default: if (src_ready_i && tx_parity_q) state_q <= ShiftMeta;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (meta_take) begin
      carry_q      <= rd_beat.data[0+:ParityMetaW];
      carry_keep_q <= '1;
    end else if (state_q == ShiftBody && shift_pop) begin
      carry_q      <= rd_beat.data[ParityMetaW+:ParityMetaW];
      carry_keep_q <= rd_beat.keep[MetaLanes+:MetaLanes];
    end
  end

  // A poisoned group's frames are headers only, ended by one empty aborted
  // beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_sent_q <= 1'b0;
    end else if (start_i) begin
      abort_sent_q <= 1'b0;
    end else if (src_valid_o && src_ready_i && tx_poisoned_q) begin
      abort_sent_q <= 1'b1;
    end
  end

  always_comb begin
    if (tx_poisoned_q) begin
      src_valid_o = tx_parity_q && !abort_sent_q;
      src_beat_o  = '0;
      src_beat_o.last    = 1'b1;
      src_beat_o.aborted = 1'b1;
    end else begin
      src_valid_o = tx_parity_q && shift_valid;
      src_beat_o  = shift_beat;
    end
  end

  assign sending_o  = tx_parity_q;
  assign start_ok_o = !held_parity_q || held_poisoned_q || shift_valid;

  // ========================================================================
  // Group done and counts
  // ========================================================================

  logic done_valid_q;
  logic frame_count_q;
  logic poisoned_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q     <= 1'b0;
      frame_count_q    <= 1'b0;
      poisoned_count_q <= 1'b0;
    end else begin
      done_valid_q     <= tlast_fire_i && tx_parity_q && tx_last_q;
      frame_count_q    <= tlast_fire_i && tx_parity_q;
      poisoned_count_q <= tlast_fire_i && tx_parity_q && tx_last_q && tx_poisoned_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tlast_fire_i && tx_parity_q && tx_last_q) begin
      parity_done_o.stream <= tx_stream_q;
      parity_done_o.slot   <= tx_slot_q;
      parity_done_o.ctx    <= tx_ctx_q;
      parity_done_o.count  <= tx_r_q;
      parity_done_o.length <= tx_wire_q;
    end
  end

  assign parity_done_valid_o = done_valid_q;

  always_comb begin
    count_o                    = '0;
    count_o[CntParityFrames]   = frame_count_q;
    count_o[CntGroupsPoisoned] = poisoned_count_q;
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // A prepared row waits in the readout FIFO with the clock stopped
  assign busy_o = encoder_active || prep_wait_q || acc_head_valid || feeding_q || shift_pop
               || (state_q == ShiftFlush) || done_valid_q || frame_count_q || poisoned_count_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_acc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) acc_push |-> acc_room)
  else $error("jsn_framer_parity: accumulate FIFO overflow");

  a_member_order :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> !feeding_q)
  else $error("jsn_framer_parity: member started while the previous one still feeds");

  a_parity_after_members :
  assert property (@(posedge clk) disable iff (!rst_n) take_parity |-> prep_done_q)
  else $error("jsn_framer_parity: parity header taken before its row was prepared");

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) fd_parity |->
      fd_i.frame.group_index >= GroupIndexW'(fd_i.frame.group_k) &&
      fd_i.frame.group_index < GroupIndexW'(fd_i.frame.group_k) + GroupIndexW'(fd_i.frame.group_r))
  else
    $error(
        "jsn_framer_parity: parity index %0d outside k %0d, r %0d",
        fd_i.frame.group_index,
        fd_i.frame.group_k,
        fd_i.frame.group_r
    );

  a_parity_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire_i |-> !tx_parity_q)
  else $error("jsn_framer_parity: data beat taken during a parity frame");

  a_shift_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat_valid && state_q == ShiftMeta |->
      rd_beat.keep == EgressKeepW'({MetaLanes{1'b1}}))
  else $error("jsn_framer_parity: row does not open with its metadata beat");

  a_no_source_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) src_ready_i && tx_parity_q |-> src_valid_o)
  else $error("jsn_framer_parity: parity beat missing inside a parity frame");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) parity_done_valid_o |=> !parity_done_valid_o)
  else $error("jsn_framer_parity: group done on two consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
