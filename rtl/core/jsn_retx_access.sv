// ==========================================================================
// jsn_retx_access.sv : window RAM port, word read and selection
// ==========================================================================

module jsn_retx_access
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned RecordW      = (Records > 1) ? $clog2(Records) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Engine step and stream
    input  window_state_e                    state_i,
    input  logic          [StreamIndexW-1:0] op_stream_i,
    input  logic          [        SeqW-1:0] op_base_i,
    input  logic          [       Words-1:0] op_valid_i,
    input  logic          [       Words-1:0] op_pend_hint_i,
    input  logic          [     Records-1:0] op_busy_i,
    // Close of a packet whose event was taken
    input  logic                             close_write_i,
    input  logic          [     WindowW-1:0] close_index_i,
    // Answer applied to its packet
    input  logic                             answer_write_i,
    input  logic          [     WindowW-1:0] answer_index_i,
    input  logic          [     RecordW-1:0] answer_record_i,
    input  grant_status_e                    answer_status_i,
    // Selection
    input  logic                             select_take_i,
    output logic                             select_read_o,
    output logic                             select_done_o,
    output logic                             select_found_o,
    output logic          [        SeqW-1:0] select_seq_o,
    output logic          [     RecordW-1:0] select_record_o,
    output logic                             alloc_write_o,
    output logic          [     WindowW-1:0] alloc_index_o,
    // Zero writes, walk and map words
    input  logic          [  WordIndexW-1:0] zero_word_i,
    input  logic          [ WordPackets-1:0] zero_slots_i,
    input  logic                             walk_start_i,
    input  logic                             map_start_i,
    input  logic          [  WordIndexW-1:0] map_word_i,
    input  logic          [ WordPackets-1:0] map_apply_i,
    input  logic          [ WordPackets-1:0] map_bits_i,
    input  logic          [     Records-1:0] rearm_i,
    // Word read and its update
    output logic          [  WordIndexW-1:0] word_o,
    output logic          [ WordPackets-1:0] word_pending_o,
    output logic          [     Records-1:0] map_free_o,
    output logic          [ WordPackets-1:0] map_pending_o,
    output logic          [ WordPackets-1:0] map_closed_o,
    output logic          [ WordPackets-1:0] walk_open_o,
    output logic          [ WordPackets-1:0] walk_passed_o,
    output logic          [        SeqW-1:0] walk_to_o,
    output logic                             ram_enable_o
);

  localparam int unsigned WindowDepth = Streams * Words;
  localparam int unsigned WindowAddrW = StreamIndexW + WordIndexW;

  // Two banks, split by the stream's top bit. A bank of 1,024 rows at full
  // size answers about 1.7 ns sooner than 2,048 rows at the slow corner, and
  // the word read starts the selection, walk and map paths of the engine.
  localparam int unsigned Banks = (Streams > 1) ? 2 : 1;
  localparam int unsigned BankIndexW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankDepth = WindowDepth / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;

  // ========================================================================
  // Declarations
  // ========================================================================

  logic [WordIndexW-1:0] op_base_word;
  logic [WordIndexW-1:0] word_q;
  logic word_valid_q;
  logic select_second_q;
  logic low_found_q;
  logic [OffsetW-1:0] low_slot_q;

  // Window RAM
  logic win_en;
  logic win_we;
  logic [WindowAddrW-1:0] win_addr;
  logic [WordBits-1:0] win_wmask;
  logic [WordBits-1:0] win_wdata;
  logic [WordBits-1:0] win_rdata;
  logic [BankIndexW-1:0] win_bank;
  logic [BankIndexW-1:0] read_bank_q;
  logic [WordBits-1:0] bank_rdata[Banks];

  assign ram_enable_o = win_en;

  // Word read
  logic [WordBits-1:0] word_data;
  logic [WordBits-1:0] map_data;
  logic map_reserved;
  logic [Words-1:0] select_hint;
  logic select_base_first;
  logic select_rest;
  logic [WordIndexW-1:0] select_rest_word;
  logic [WordIndexW-1:0] select_word;
  logic [WordPackets-1:0] select_low;
  logic select_found;
  logic [RecordW-1:0] alloc_record;

  assign op_base_word = op_base_i[WindowW-1:OffsetW];

  // ========================================================================
  // Map update and selection in the word read
  // ========================================================================

  // The valid bit of a word is taken with its read, and no step changes it
  // before the data is used, so the 256-bit select starts at a flop
  assign word_data = word_valid_q ? win_rdata : '0;
  assign select_hint = op_pend_hint_i & op_valid_i;

  jsn_retx_word #(
      .Records(Records)
  ) u_word (
      .word_data_i        (word_data),
      .apply_i            (map_apply_i),
      .bits_i             (map_bits_i),
      .rearm_i            (rearm_i),
      .base_i             (op_base_i),
      .word_i             (word_q),
      .hint_i             (select_hint),
      .second_i           (select_second_q),
      .low_found_i        (low_found_q),
      .low_slot_i         (low_slot_q),
      .busy_i             (op_busy_i),
      .map_data_o         (map_data),
      .map_free_o         (map_free_o),
      .map_pending_o      (map_pending_o),
      .map_closed_o       (map_closed_o),
      .map_reserved_o     (map_reserved),
      .word_pending_o     (word_pending_o),
      .walk_open_o        (walk_open_o),
      .walk_passed_o      (walk_passed_o),
      .walk_to_o          (walk_to_o),
      .select_base_first_o(select_base_first),
      .select_rest_o      (select_rest),
      .select_rest_word_o (select_rest_word),
      .select_word_o      (select_word),
      .select_low_o       (select_low),
      .select_found_o     (select_found),
      .alloc_record_o     (alloc_record),
      .alloc_index_o      (alloc_index_o)
  );

  assign select_read_o = select_take_i && (select_hint != '0);
  assign select_done_o = ((state_i == StSelect) &&
      (select_found || (word_q != op_base_word) || select_second_q || !select_rest)) ||
      (select_take_i && (select_hint == '0));
  assign select_found_o = (state_i == StSelect) && select_found;
  assign select_seq_o = window_seq(op_base_i, alloc_index_o);
  assign select_record_o = alloc_record;
  assign alloc_write_o = select_found_o && select_done_o;
  assign word_o = word_q;

  // ========================================================================
  // Word registers
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_second_q <= 1'b0;
      low_found_q     <= 1'b0;
    end else if (select_read_o) begin
      select_second_q <= !select_base_first;
      low_found_q     <= 1'b0;
    end else if ((state_i == StSelect) && !select_done_o) begin
      select_second_q <= 1'b1;
      low_found_q     <= (select_low != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (select_take_i) begin
      word_q       <= select_word;
      word_valid_q <= op_valid_i[select_word];
    end
    if (walk_start_i) begin
      word_q       <= op_base_word;
      word_valid_q <= op_valid_i[op_base_word];
    end
    if (map_start_i) begin
      word_q       <= map_word_i;
      word_valid_q <= op_valid_i[map_word_i];
    end
    if ((state_i == StSelect) && !select_done_o) begin
      word_q       <= select_rest_word;
      word_valid_q <= op_valid_i[select_rest_word];
      low_slot_q   <= first_set(select_low);
    end
  end

  // ========================================================================
  // Window RAM access
  // ========================================================================

  always_comb begin
    win_en    = 1'b0;
    win_we    = 1'b0;
    win_addr  = {op_stream_i, op_base_word};
    win_wmask = '1;
    win_wdata = '0;
    unique case (state_i)
      StIdle: begin
        if (close_write_i) begin
          win_en    = 1'b1;
          win_we    = 1'b1;
          win_addr  = {op_stream_i, close_index_i[WindowW-1:OffsetW]};
          win_wmask = code_mask(WordPackets'(1) << close_index_i[OffsetW-1:0]);
          win_wdata = {WordPackets{CodeClosed}};
        end else if (answer_write_i) begin
          win_en = 1'b1;
          win_we = 1'b1;
          win_addr = {op_stream_i, answer_index_i[WindowW-1:OffsetW]};
          win_wmask = code_mask(WordPackets'(1) << answer_index_i[OffsetW-1:0]);
          win_wdata = (answer_status_i == GrantOk) ?
              {WordPackets{CodeRecord + code_t'(answer_record_i)}} : '0;
        end else if (select_read_o) begin
          win_en   = 1'b1;
          win_addr = {op_stream_i, select_word};
        end
      end
      StZero: begin
        win_en    = 1'b1;
        win_we    = 1'b1;
        win_addr  = {op_stream_i, zero_word_i};
        win_wmask = code_mask(zero_slots_i);
      end
      StNext: begin
        if (walk_start_i) begin
          win_en = 1'b1;
        end else if (map_start_i) begin
          win_en   = 1'b1;
          win_addr = {op_stream_i, map_word_i};
        end
      end
      StWalk: begin
        if (map_start_i) begin
          win_en   = 1'b1;
          win_addr = {op_stream_i, map_word_i};
        end
      end
      StMap: begin
        win_en    = 1'b1;
        win_we    = 1'b1;
        win_addr  = {op_stream_i, word_q};
        win_wdata = map_data;
      end
      StSelect: begin
        if (!select_found && (word_q == op_base_word) && !select_second_q && select_rest) begin
          win_en   = 1'b1;
          win_addr = {op_stream_i, select_rest_word};
        end
      end
      default: ;
    endcase
  end

  if (Banks > 1) begin : g_banked
    assign win_bank = BankIndexW'(win_addr >> BankAddrW);

    always_ff @(posedge clk) begin
      if (win_en && !win_we) read_bank_q <= win_bank;
    end
  end else begin : g_single
    assign win_bank    = '0;
    assign read_bank_q = '0;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    jsn_ram_sp #(
        .WIDTH(WordBits),
        .DEPTH(BankDepth)
    ) u_window (
        .clk  (clk),
        .en   (win_en && (win_bank == BankIndexW'(bank))),
        .we   (win_we),
        .addr (BankAddrW'(win_addr)),
        .wmask(win_wmask),
        .wdata(win_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  assign win_rdata = bank_rdata[read_bank_q];

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_write_o |-> !op_busy_i[alloc_record])
  else
    $error("jsn_retx_access: record %0d of stream %0d allocated twice", alloc_record, op_stream_i);

  a_code_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (state_i == StMap) |-> !map_reserved)
  else $error("jsn_retx_access: reserved state code written");

  a_map_record_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_i == StMap) |-> ((map_free_o & ~op_busy_i) == '0))
  else $error("jsn_retx_access: packet refers to a free record");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
