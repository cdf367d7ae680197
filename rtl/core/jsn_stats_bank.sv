// ==========================================================================
// jsn_stats_bank.sv : counter pair RAM bank with read-modify-write
// ==========================================================================

module jsn_stats_bank
  import jsn_pkg::*;
#(
    parameter  int Sources    = 2,
    parameter  int Words      = 256,
    parameter  int QueueDepth = 4,
    parameter  int MaxWait    = 16,
    parameter  int AmountW    = StatAmountW,
    localparam int AddrWidth  = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [  Sources-1:0]                             push_valid_i,
    output logic [  Sources-1:0]                             push_ready_o,
    input  logic [  Sources-1:0][AddrWidth-1:0]              push_addr_i,
    input  logic [  Sources-1:0][          1:0][AmountW-1:0] push_amount_i,
    input  logic                                             read_valid_i,
    input  logic [AddrWidth-1:0]                             read_addr_i,
    output logic [          1:0][  StatW-1:0]                read_word_o,
    output logic                                             busy_o
);

  localparam int SourceWidth = (Sources > 1) ? $clog2(Sources) : 1;
  localparam int PtrWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int LevelWidth = (QueueDepth > 0) ? $clog2(QueueDepth + 1) : 1;
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(QueueDepth - 1);
  localparam logic [SourceWidth-1:0] LastSource = SourceWidth'(Sources - 1);

  typedef struct packed {
    logic [AddrWidth-1:0]    addr;
    logic [1:0][AmountW-1:0] amount;
  } op_t;

  // ========================================================================
  // Source queues
  // ========================================================================

  logic [Sources-1:0] queue_valid;
  logic [Sources-1:0] pop;
  op_t                queue_head  [Sources];

  // Without queues (QueueDepth 0) a source holds its operation until it is
  // issued, and push_ready_o is the issue
  if (QueueDepth == 0) begin : g_direct
    for (genvar source = 0; source < Sources; source++) begin : g_source
      assign queue_valid[source] = push_valid_i[source];
      assign queue_head[source]  = '{addr: push_addr_i[source], amount: push_amount_i[source]};
    end
    assign push_ready_o = pop;
  end else begin : g_queued
    assign push_ready_o = '1;
  end

  for (genvar source = 0; source < Sources && QueueDepth > 0; source++) begin : g_queue
    op_t                   entry  [QueueDepth];
    logic [  PtrWidth-1:0] wr_ptr;
    logic [  PtrWidth-1:0] rd_ptr;
    logic [LevelWidth-1:0] level;
    logic                  push;
    logic                  full;

    assign push = push_valid_i[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        level  <= '0;
      end else begin
        if (push) wr_ptr <= (wr_ptr == LastEntry) ? '0 : wr_ptr + 1'b1;
        if (pop[source]) rd_ptr <= (rd_ptr == LastEntry) ? '0 : rd_ptr + 1'b1;
        if (push && !pop[source]) level <= level + 1'b1;
        if (pop[source] && !push) level <= level - 1'b1;
      end
    end

    // A push into a full queue is taken only when the head leaves in the
    // same cycle, and then overwrites the head after it was read
    always_ff @(posedge clk) begin
      if (push) entry[wr_ptr] <= '{addr: push_addr_i[source], amount: push_amount_i[source]};
    end

    assign queue_valid[source] = (level != '0);
    assign full                = (level == LevelWidth'(QueueDepth));
    assign queue_head[source]  = entry[rd_ptr];
  end

  // ========================================================================
  // Round robin, reads first
  // ========================================================================

  logic                   granted;
  logic [SourceWidth-1:0] winner;
  logic [SourceWidth-1:0] first_q;

  always_comb begin
    logic [SourceWidth:0] candidate;
    granted = 1'b0;
    winner  = '0;
    for (int offset = 0; offset < Sources; offset++) begin
      candidate = {1'b0, first_q} + (SourceWidth + 1)'(offset);
      if (candidate > (SourceWidth + 1)'(LastSource)) begin
        candidate = candidate - (SourceWidth + 1)'(Sources);
      end
      if (!granted && queue_valid[candidate[SourceWidth-1:0]]) begin
        granted = 1'b1;
        winner  = candidate[SourceWidth-1:0];
      end
    end
    if (read_valid_i) granted = 1'b0;
  end

  always_comb begin
    pop = '0;
    if (granted) pop[winner] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (granted) begin
      first_q <= (winner == LastSource) ? '0 : winner + 1'b1;
    end
  end

  // ========================================================================
  // Issue
  // ========================================================================

  logic [Words-1:0] word_valid_q;
  logic             issue_valid;
  logic             issue_write;
  op_t              issue_op;
  logic             forward;
  logic             stored;
  logic             ram_rd_en;

  logic             s1_valid_q;
  logic             s1_write_q;
  logic             s1_forward_q;
  logic             s1_stored_q;
  op_t              s1_op_q;

  assign issue_write = granted;
  assign issue_valid = read_valid_i || granted;
  assign issue_op    = read_valid_i ? '{addr: read_addr_i, amount: '0} : queue_head[winner];

  // The RAM cannot read the word written in the same cycle, so an operation
  // right behind a write of its word takes the written value instead
  assign forward     = s1_valid_q && s1_write_q && (s1_op_q.addr == issue_op.addr);
  assign stored      = word_valid_q[issue_op.addr] && !forward;
  assign ram_rd_en   = issue_valid && stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_write_q   <= 1'b0;
      s1_forward_q <= 1'b0;
      s1_stored_q  <= 1'b0;
    end else begin
      s1_valid_q   <= issue_valid;
      s1_write_q   <= issue_write;
      s1_forward_q <= issue_valid && forward;
      s1_stored_q  <= issue_valid && stored;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) s1_op_q <= issue_op;
  end

  // ========================================================================
  // Update and write
  // ========================================================================

  logic [1:0][StatW-1:0] ram_rd_data;
  logic [1:0][StatW-1:0] old_word;
  logic [1:0][StatW-1:0] new_word;
  logic [1:0][StatW-1:0] last_word_q;
  logic [1:0][StatW-1:0] ram_wr_mask;
  logic                  ram_wr_en;
  logic                  fresh;

  assign old_word  = s1_forward_q ? last_word_q : (s1_stored_q ? ram_rd_data : '0);
  assign ram_wr_en = s1_valid_q && s1_write_q;

  // A word's first write covers both halves, so an unwritten half reads 0
  assign fresh     = !s1_forward_q && !s1_stored_q;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      new_word[half]    = old_word[half] + StatW'(s1_op_q.amount[half]);
      ram_wr_mask[half] = (fresh || (s1_op_q.amount[half] != '0)) ? '1 : '0;
    end
  end

  assign read_word_o = old_word;

  always_ff @(posedge clk) begin
    if (ram_wr_en) last_word_q <= new_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= '0;
    end else if (ram_wr_en) begin
      word_valid_q[s1_op_q.addr] <= 1'b1;
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(2 * StatW),
      .DEPTH(Words)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(s1_op_q.addr),
      .wr_mask(ram_wr_mask),
      .wr_data(new_word),
      .rd_en  (ram_rd_en),
      .rd_addr(issue_op.addr),
      .rd_data(ram_rd_data)
  );

  assign busy_o = (|queue_valid) || s1_valid_q;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  for (genvar source = 0; source < Sources && QueueDepth > 0; source++) begin : g_queue_checks
    a_queue_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     push_valid_i[source] && g_queue[source].full |-> pop[source])
    else $error("jsn_stats_bank: queue %0d overflow, a count is lost", source);

    a_push_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     push_valid_i[source] |-> int'(push_addr_i[source]) < Words)
    else
      $error(
          "jsn_stats_bank: queue %0d address %0d beyond %0d", source, push_addr_i[source], Words
      );
  end

  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_i |-> int'(read_addr_i) < Words)
  else $error("jsn_stats_bank: read address %0d beyond %0d", read_addr_i, Words);

  a_ram_enable_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ram_rd_en || ram_wr_en) |-> (read_valid_i || busy_o))
  else $error("jsn_stats_bank: RAM enabled with nothing to do");

  // Queue wait, counted in clock edges. Every edge is present while an entry
  // waits because a queue that is not empty keeps the unit clocked.
  longint unsigned edge_count;
  always_ff @(posedge clk) edge_count <= edge_count + 1;

  // Longest wait seen, for the testbench report
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned wait_seen[Sources];
  /* verilator lint_on UNUSEDSIGNAL */

  if (QueueDepth == 0) begin : g_direct_wait
    for (genvar source = 0; source < Sources; source++) begin : g_source
      assign wait_seen[source] = 0;
    end
  end

  for (genvar source = 0; source < Sources && QueueDepth > 0; source++) begin : g_wait_checks
    longint unsigned pushed_at[QueueDepth];
    longint unsigned waited;

    assign waited = edge_count - pushed_at[g_queue[source].rd_ptr];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_seen[source] <= 0;
      end else if (pop[source] && waited > wait_seen[source]) begin
        wait_seen[source] <= waited;
      end
    end

    always_ff @(posedge clk) begin
      if (push_valid_i[source]) pushed_at[g_queue[source].wr_ptr] <= edge_count;
    end

    a_queue_wait :
    assert property (@(posedge clk) disable iff (!rst_n) pop[source] |-> waited <= 64'(MaxWait))
    else
      $error(
          "jsn_stats_bank: queue %0d entry waited %0d edges, bound %0d", source, waited, MaxWait
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
