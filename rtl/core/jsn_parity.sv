// ==========================================================================
// jsn_parity.sv : Reed-Solomon parity accumulator of one port
// ==========================================================================

module jsn_parity
  import jsn_pkg::*;
  import jsn_parity_pkg::*;
  import jsn_parity_coeff_pkg::*;
#(
    parameter jsn_cfg_t Cfg       = JsnCfgDefault,
    parameter type      acc_t     = jsn_parity_pkg::parity_acc_t,
    parameter type      rd_req_t  = jsn_parity_pkg::parity_rd_req_t,
    parameter type      rd_beat_t = jsn_pkg::egress_beat_t
) (
    input logic clk,
    input logic rst_n,

    input  logic acc_valid_i,
    output logic acc_ready_o,
    input  acc_t acc_i,

    input  logic            clear_valid_i,
    output logic            clear_ready_o,
    input  logic [CtxW-1:0] clear_ctx_i,

    input  logic    rd_req_valid_i,
    output logic    rd_req_ready_o,
    input  rd_req_t rd_req_i,

    output logic                 rd_beat_valid_o,
    input  logic                 rd_beat_ready_i,
    output rd_beat_t             rd_beat_o,
    output logic     [CsumW-1:0] row_csum_o,
    output logic     [ LenW-1:0] row_length_o,
    output logic                 active_o
);

  localparam int unsigned NumCtx = Cfg.num_parity_ctx;
  localparam int unsigned CtxIndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned Lanes = EgressKeepW;
  localparam int unsigned Words = EgressDataW / 16;
  localparam int unsigned MetaWords = ParityMetaW / 16;
  localparam int unsigned BankDepth = NumCtx * ParityRowBeats / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned MetaAddrW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned RowBeatCountW = ParityBeatW + 1;

  // The tree registers its input and once more inside
  localparam int unsigned CsumPipeline = 1;
  localparam int unsigned CsumLatency = CsumPipeline + 1;

  // Payload beats alternate between an even and an odd bank. A frame starts
  // with its metadata block in the metadata store, so a RAM is read at most
  // every other cycle and its write-back slots in between.
  typedef enum logic [1:0] {
    TargetEven = 2'd0,
    TargetOdd  = 2'd1,
    TargetMeta = 2'd2
  } target_e;

  typedef logic [ParityRows-1:0][EgressDataW-1:0] row_words_t;

  // ========================================================================
  // Helpers
  // ========================================================================

  function automatic target_e target_of(input parity_kind_e kind, input logic odd);
    if (kind == ParityMeta) return TargetMeta;
    return odd ? TargetOdd : TargetEven;
  endfunction

  function automatic logic [ParityRows-1:0][7:0] coeff_set(
      input logic [KW-1:0] k, input logic [GroupIndexW-1:0] index, input logic [RW-1:0] r);
    logic [ParityRows-1:0][7:0] coeff;
    logic [$clog2(CoeffMaxK)-1:0] exponent;
    exponent = $clog2(CoeffMaxK)'(k - KW'(1) - KW'(index));
    for (int row = 0; row < ParityRows; row++) begin
      if (RW'(row) < r && r <= RW'(ParityRows)) begin
        coeff[row] = ParityCoeff[ParityRowW'(r-RW'(1))][row][exponent];
      end else begin
        coeff[row] = '0;
      end
    end
    return coeff;
  endfunction

  function automatic logic [LaneCountW-1:0] lane_count(input logic [Lanes-1:0] keep);
    logic [LaneCountW-1:0] count;
    count = '0;
    for (int lane = 0; lane < Lanes; lane++) count += LaneCountW'(keep[lane]);
    return count;
  endfunction

  function automatic logic [RowBeatCountW-1:0] beats_of(input logic [LenW-1:0] length);
    return RowBeatCountW'((length + LenW'(Lanes - 1)) >> $clog2(Lanes));
  endfunction

  // ========================================================================
  // Input stage
  // ========================================================================

  logic                                take;
  logic                                s1_valid;
  parity_kind_e                        s1_kind;
  logic         [       CtxW-1:0]      s1_ctx;
  logic         [ParityBeatW-1:0]      s1_beat;
  logic                                s1_last;
  logic         [ LaneCountW-1:0]      s1_bytes;
  logic         [         RW-1:0]      s1_r;
  logic         [ ParityRows-1:0]      s1_rows;
  logic         [EgressDataW-1:0]      s1_data;
  logic         [ ParityRows-1:0][7:0] s1_coeff;
  target_e                             s1_target;
  logic         [EgressKeepW-1:0]      in_keep;
  logic         [EgressDataW-1:0]      in_data;
  logic                                hazard;

  // A beat that would read the RAM written back in the same cycle waits
  assign hazard = s1_valid && (target_of(acc_i.kind, acc_i.beat[0]) == s1_target);
  assign acc_ready_o = !hazard;
  assign take = acc_valid_i && acc_ready_o;

  assign in_keep = (acc_i.kind == ParityMeta) ? EgressKeepW'({ParityMetaBytes{1'b1}}) : acc_i.keep;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      in_data[8*lane+:8] = acc_i.data[8*lane+:8] & {8{in_keep[lane]}};
    end
  end

  // Held between beats, so the multipliers do not toggle while idle
  always_ff @(posedge clk) begin
    if (take) begin
      s1_kind  <= acc_i.kind;
      s1_ctx   <= acc_i.ctx;
      s1_beat  <= acc_i.beat;
      s1_last  <= acc_i.last;
      s1_bytes <= lane_count(in_keep);
      s1_r     <= acc_i.r;
      s1_data  <= in_data;
      s1_coeff <= coeff_set(acc_i.k, acc_i.index, acc_i.r);
      for (int row = 0; row < ParityRows; row++) s1_rows[row] <= RW'(row) < acc_i.r;
      s1_target <= target_of(acc_i.kind, acc_i.beat[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  // ========================================================================
  // Context state
  // ========================================================================

  logic [     LenW-1:0] length_q     [NumCtx];
  logic                 meta_valid_q [NumCtx];
  logic [       RW-1:0] rows_q       [NumCtx];
  logic [CtxIndexW-1:0] s1_index;
  logic [     LenW-1:0] s1_length;
  logic [     LenW-1:0] s1_end;
  logic                 s1_old_valid;
  logic                 clear_take;
  logic [CtxIndexW-1:0] clear_index;

  assign s1_index = CtxIndexW'(s1_ctx);
  assign s1_length = length_q[s1_index];
  assign s1_end = LenW'({s1_beat, 5'b0}) + LenW'(s1_bytes);
  assign s1_old_valid = (s1_kind == ParityMeta) ? meta_valid_q[s1_index] :
      (RowBeatCountW'(s1_beat) < beats_of(
      s1_length
  ));

  assign clear_take = clear_valid_i && clear_ready_o;
  assign clear_index = CtxIndexW'(clear_ctx_i);

  // Lengths grow at the last beat of a frame, so beats of the same frame
  // compare against the length of the frames before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        length_q[ctx]     <= '0;
        meta_valid_q[ctx] <= 1'b0;
        rows_q[ctx]       <= '0;
      end
    end else begin
      if (s1_valid) begin
        rows_q[s1_index] <= s1_r;
        if (s1_kind == ParityMeta) meta_valid_q[s1_index] <= 1'b1;
        if (s1_kind == ParityPayload && s1_last && s1_end > s1_length) length_q[s1_index] <= s1_end;
      end
      if (clear_take) begin
        length_q[clear_index]     <= '0;
        meta_valid_q[clear_index] <= 1'b0;
        rows_q[clear_index]       <= '0;
      end
    end
  end

  // ========================================================================
  // Multipliers
  // ========================================================================

  row_words_t product;

  jsn_parity_lanes #(
      .LANES(Lanes),
      .ROWS (ParityRows)
  ) u_lanes (
      .coeff_i  (s1_coeff),
      .data_i   (s1_data),
      .product_o(product)
  );

  // ========================================================================
  // Write-back stage
  // ========================================================================

  logic                         s2_valid;
  logic       [       CtxW-1:0] s2_ctx;
  logic       [ParityBeatW-2:0] s2_half;
  logic       [ ParityRows-1:0] s2_rows;
  logic                         s2_old_valid;
  target_e                      s2_target;
  row_words_t                   s2_product;
  row_words_t                   s2_old;
  row_words_t                   s2_new;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_ctx       <= s1_ctx;
      s2_half      <= s1_beat[ParityBeatW-1:1];
      s2_rows      <= s1_rows;
      s2_old_valid <= s1_old_valid;
      s2_target    <= s1_target;
      s2_product   <= product;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // ========================================================================
  // Row stores
  // ========================================================================

  row_words_t                                    even_rdata;
  row_words_t                                    odd_rdata;
  logic       [ ParityRows-1:0][ParityMetaW-1:0] meta_rdata;
  logic                                          out_read;
  logic       [ ParityRowW-1:0]                  out_row;
  target_e                                       out_target;
  logic       [       CtxW-1:0]                  out_ctx;
  logic       [ParityBeatW-1:0]                  out_beat;
  logic                                          out_grant;
  logic                                          out_meta_beat;
  logic       [ ParityRows-1:0]                  row_grant;
  logic       [ ParityRows-1:0][ParityMetaW-1:0] meta_wdata;
  logic       [ ParityRows-1:0][ParityMetaW-1:0] meta_wmask;
  logic                                          meta_read;
  logic                                          meta_write;
  logic                                          meta_out;
  logic                                          meta_en;
  logic       [  MetaAddrW-1:0]                  meta_addr;

  for (genvar row = 0; row < ParityRows; row++) begin : g_store
    logic                 read_even;
    logic                 read_odd;
    logic                 write_even;
    logic                 write_odd;
    logic                 out_even;
    logic                 out_odd;
    logic                 even_en;
    logic                 even_we;
    logic [BankAddrW-1:0] even_addr;
    logic                 odd_en;
    logic                 odd_we;
    logic [BankAddrW-1:0] odd_addr;
    logic [BankAddrW-1:0] s1_addr;
    logic [BankAddrW-1:0] s2_addr;
    logic [BankAddrW-1:0] out_addr;

    assign read_even = s1_valid && s1_rows[row] && (s1_target == TargetEven);
    assign read_odd = s1_valid && s1_rows[row] && (s1_target == TargetOdd);
    assign write_even = s2_valid && s2_rows[row] && (s2_target == TargetEven);
    assign write_odd = s2_valid && s2_rows[row] && (s2_target == TargetOdd);

    // Readout takes a RAM only in a cycle the accumulation leaves it idle
    assign out_even = out_read && (out_row == ParityRowW'(row)) && (out_target == TargetEven) &&
        !read_even && !write_even;
    assign out_odd = out_read && (out_row == ParityRowW'(row)) && (out_target == TargetOdd) &&
        !read_odd && !write_odd;
    assign row_grant[row] = out_even || out_odd;

    assign s1_addr = BankAddrW'({CtxIndexW'(s1_ctx), s1_beat[ParityBeatW-1:1]});
    assign s2_addr = BankAddrW'({CtxIndexW'(s2_ctx), s2_half});
    assign out_addr = BankAddrW'({CtxIndexW'(out_ctx), out_beat[ParityBeatW-1:1]});

    assign even_en = read_even || write_even || out_even;
    assign even_we = write_even;
    assign even_addr = write_even ? s2_addr : (read_even ? s1_addr : out_addr);

    assign odd_en = read_odd || write_odd || out_odd;
    assign odd_we = write_odd;
    assign odd_addr = write_odd ? s2_addr : (read_odd ? s1_addr : out_addr);

    jsn_ram_sp #(
        .WIDTH(EgressDataW),
        .DEPTH(BankDepth)
    ) u_even (
        .clk  (clk),
        .en   (even_en),
        .we   (even_we),
        .addr (even_addr),
        .wmask({EgressDataW{1'b1}}),
        .wdata(s2_new[row]),
        .rdata(even_rdata[row])
    );

    jsn_ram_sp #(
        .WIDTH(EgressDataW),
        .DEPTH(BankDepth)
    ) u_odd (
        .clk  (clk),
        .en   (odd_en),
        .we   (odd_we),
        .addr (odd_addr),
        .wmask({EgressDataW{1'b1}}),
        .wdata(s2_new[row]),
        .rdata(odd_rdata[row])
    );

    assign meta_wdata[row] = s2_new[row][ParityMetaW-1:0];
    assign meta_wmask[row] = {ParityMetaW{s2_rows[row]}};

    // Words beyond the row length read as zero
    always_comb begin
      unique case (s2_target)
        TargetEven: s2_old[row] = even_rdata[row];
        TargetOdd:  s2_old[row] = odd_rdata[row];
        default:    s2_old[row] = EgressDataW'(meta_rdata[row]);
      endcase
      if (!s2_old_valid) s2_old[row] = '0;
    end

    assign s2_new[row] = s2_old[row] ^ s2_product[row];
  end

  // One metadata word holds the four rows of a context, each written under
  // its own mask
  assign meta_read  = s1_valid && (s1_target == TargetMeta);
  assign meta_write = s2_valid && (s2_target == TargetMeta);
  assign meta_out   = out_read && (out_target == TargetMeta) && !meta_read && !meta_write;
  assign meta_en    = meta_read || meta_write || meta_out;
  assign meta_addr  = MetaAddrW'(meta_write ? s2_ctx : (meta_read ? s1_ctx : out_ctx));

  jsn_ram_sp #(
      .WIDTH(ParityRows * ParityMetaW),
      .DEPTH(NumCtx)
  ) u_meta (
      .clk  (clk),
      .en   (meta_en),
      .we   (meta_write),
      .addr (meta_addr),
      .wmask(meta_wmask),
      .wdata(meta_wdata),
      .rdata(meta_rdata)
  );

  assign out_grant = (|row_grant) || meta_out;

  // ========================================================================
  // Row checksums
  // ========================================================================

  // Each write adds its new words and subtracts its old ones
  logic [      CsumW-1:0]            csum_q      [     NumCtx] [ParityRows];
  logic [ ParityRows-1:0]            delta_valid;
  logic [ ParityRows-1:0][CsumW-1:0] delta;
  logic [CsumLatency-1:0]            delay_valid;
  logic [       CtxW-1:0]            delay_ctx   [CsumLatency];

  for (genvar row = 0; row < ParityRows; row++) begin : g_csum
    logic [2*Words-1:0][CsumW-1:0] words;

    // Big-endian words, byte 2w in the high half
    always_comb begin
      for (int word = 0; word < Words; word++) begin
        words[word] = {s2_new[row][16*word+:8], s2_new[row][16*word+8+:8]};
        words[Words+word] = ~{s2_old[row][16*word+:8], s2_old[row][16*word+8+:8]};
        if (s2_target == TargetMeta && word >= MetaWords) begin
          words[word]       = '0;
          words[Words+word] = '0;
        end
      end
    end

    jsn_csum_tree #(
        .NUM_WORDS(2 * Words),
        .PIPELINE (CsumPipeline)
    ) u_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s2_valid && s2_rows[row]),
        .in_words (words),
        .out_valid(delta_valid[row]),
        .out_sum  (delta[row])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[CsumLatency-2:0], s2_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) delay_ctx[0] <= s2_ctx;
    for (int stage = 1; stage < CsumLatency; stage++) begin
      if (delay_valid[stage-1]) delay_ctx[stage] <= delay_ctx[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        for (int row = 0; row < ParityRows; row++) csum_q[ctx][row] <= '0;
      end
    end else begin
      for (int row = 0; row < ParityRows; row++) begin
        if (delta_valid[row]) begin
          csum_q[CtxIndexW'(delay_ctx[CsumLatency-1])][row] <=
              csum_add(csum_q[CtxIndexW'(delay_ctx[CsumLatency-1])][row], delta[row]);
        end
      end
      if (clear_take) begin
        for (int row = 0; row < ParityRows; row++) csum_q[clear_index][row] <= '0;
      end
    end
  end

  // ========================================================================
  // Busy contexts
  // ========================================================================

  function automatic logic ctx_busy(input logic [CtxW-1:0] ctx);
    logic busy;
    busy = (s1_valid && s1_ctx == ctx) || (s2_valid && s2_ctx == ctx);
    for (int stage = 0; stage < CsumLatency; stage++) begin
      busy |= delay_valid[stage] && (delay_ctx[stage] == ctx);
    end
    return busy;
  endfunction

  logic out_active;
  logic [CtxW-1:0] out_active_ctx;
  logic [CtxIndexW-1:0] request_index;
  logic readout_busy;

  assign clear_ready_o = !ctx_busy(clear_ctx_i) && !(out_active && out_active_ctx == clear_ctx_i);
  assign request_index = CtxIndexW'(rd_req_i.ctx);

  // ========================================================================
  // Row readout
  // ========================================================================

  jsn_parity_readout #(
      .rd_req_t (rd_req_t),
      .rd_beat_t(rd_beat_t)
  ) u_readout (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (rd_req_valid_i),
      .req_ready_o     (rd_req_ready_o),
      .req_i           (rd_req_i),
      .req_busy_i      (ctx_busy(rd_req_i.ctx)),
      .req_length_i    (length_q[request_index]),
      .req_meta_valid_i(meta_valid_q[request_index]),
      .req_rows_i      (rows_q[request_index]),
      .req_csum_i      (csum_q[request_index][rd_req_i.row]),
      .active_o        (out_active),
      .active_ctx_o    (out_active_ctx),
      .read_o          (out_read),
      .read_row_o      (out_row),
      .read_meta_o     (out_meta_beat),
      .read_ctx_o      (out_ctx),
      .read_beat_o     (out_beat),
      .grant_i         (out_grant),
      .even_rdata_i    (even_rdata),
      .odd_rdata_i     (odd_rdata),
      .meta_rdata_i    (meta_rdata),
      .beat_valid_o    (rd_beat_valid_o),
      .beat_ready_i    (rd_beat_ready_i),
      .beat_o          (rd_beat_o),
      .row_csum_o      (row_csum_o),
      .row_length_o    (row_length_o),
      .busy_o          (readout_busy)
  );

  assign out_target = target_of(out_meta_beat ? ParityMeta : ParityPayload, out_beat[0]);

  // ========================================================================
  // Activity
  // ========================================================================

  // The row checksums settle CsumLatency cycles after the write-back
  assign active_o = acc_valid_i || clear_valid_i || rd_req_valid_i || s1_valid || s2_valid
                 || (|delay_valid) || readout_busy;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid_i || clear_valid_i || rd_req_valid_i || rd_beat_valid_o && rd_beat_ready_i |->
      active_o)
  else $error("jsn_parity: request while the unit is inactive");

  a_active_meta :
  assert property (@(posedge clk) disable iff (!rst_n) meta_en |-> active_o)
  else $error("jsn_parity: metadata RAM enabled while the unit is inactive");

  for (genvar row = 0; row < ParityRows; row++) begin : g_active_checks
    a_active_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_store[row].even_en || g_store[row].odd_en |-> active_o)
    else $error("jsn_parity: row %0d RAM enabled while the unit is inactive", row);
  end

  a_acc_held :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid_i && !acc_ready_o |=>
      acc_valid_i && $stable(
      acc_i
  ))
  else $error("jsn_parity: accumulate beat dropped or changed while waiting");

  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid_i && !clear_ready_o |=>
      clear_valid_i && $stable(
      clear_ctx_i
  ))
  else $error("jsn_parity: clear dropped or changed while waiting");

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid_i && !rd_req_ready_o |=>
      rd_req_valid_i && $stable(
      rd_req_i
  ))
  else $error("jsn_parity: readout request dropped or changed while waiting");

  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_valid_i |-> int'(acc_i.ctx) < NumCtx) and
      (clear_valid_i |-> int'(clear_ctx_i) < NumCtx) and
      (rd_req_valid_i |-> int'(rd_req_i.ctx) < NumCtx))
  else $error("jsn_parity: context beyond %0d", NumCtx);

  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid_i |->
      acc_i.r >= RW'(1) && acc_i.r <= RW'(ParityRows) && acc_i.k >= KW'(1) &&
      acc_i.k <= KW'(CoeffMaxK) && KW'(acc_i.index) < acc_i.k)
  else $error("jsn_parity: k %0d, r %0d or index %0d out of range", acc_i.k, acc_i.r, acc_i.index);

  a_keep_shape :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid_i && acc_i.kind == ParityPayload |->
      acc_i.keep != '0 && (acc_i.keep & (acc_i.keep + 1'b1)) == '0 &&
      (acc_i.last || acc_i.keep == '1))
  else $error("jsn_parity: keep %h of beat %0d is not a run from byte 0", acc_i.keep, acc_i.beat);

  a_rows_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && rows_q[s1_index] != '0 |->
      rows_q[s1_index] == s1_r)
  else $error("jsn_parity: r of context %0d changed within a group", s1_ctx);

  a_ram_free :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s2_valid |-> s1_target != s2_target)
  else $error("jsn_parity: read and write-back of the same RAM in one cycle");

  a_readout_alone :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid_i && out_active |->
      acc_i.ctx != out_active_ctx)
  else $error("jsn_parity: context %0d accumulates during its readout", acc_i.ctx);

  a_clear_request :
  assert property (@(posedge clk) disable iff (!rst_n) clear_take && rd_req_valid_i && rd_req_ready_o |->
      clear_ctx_i != rd_req_i.ctx)
  else $error("jsn_parity: clear and readout of context %0d together", clear_ctx_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
