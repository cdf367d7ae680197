// ==========================================================================
// jsn_ingest_stage.sv : beat staging FIFO on a single-port RAM
// ==========================================================================

module jsn_ingest_stage
  import jsn_pkg::*;
#(
    parameter  int unsigned DataW  = IngestDataW,
    parameter  int unsigned SideW  = 6,
    parameter  int unsigned Depth  = 32,
    localparam int unsigned CountW = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_i,
    input  logic [ DataW-1:0] push_data_i,
    input  logic [ SideW-1:0] push_side_i,
    input  logic              pop_i,
    output logic [CountW-1:0] out_count_o,
    output logic [ DataW-1:0] out_data_o,
    output logic [ SideW-1:0] out_side_o,
    output logic              busy_o
);

  // A RAM word holds two beats, so one port serves one write and one read
  // per two beats. The even beat waits in a register for its odd partner,
  // which is written with it in its own accept cycle. The head queue of
  // four beats keeps the output going while the port writes.
  localparam int unsigned Words = Depth / 2;
  localparam int unsigned WordIndexW = $clog2(Words);
  localparam int unsigned IndexW = $clog2(Depth) + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIndexW = $clog2(QueueDepth);
  localparam int unsigned ReadRoom = QueueDepth - 2;

  typedef logic [IndexW-1:0] index_t;

  // ========================================================================
  // Write side
  // ========================================================================

  index_t             push_index_q;
  index_t             written_q;
  logic   [DataW-1:0] even_data_q;
  logic               even_valid_q;
  logic               even_written_q;
  logic   [SideW-1:0] side_q         [Depth];

  logic               pair_write;
  logic               flush_write;
  logic               read_wanted;
  logic               ram_read;

  // The odd beat closes the pair in its accept cycle
  assign pair_write  = push_i && push_index_q[0];
  assign flush_write = even_valid_q && !even_written_q && !push_i && !read_wanted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_index_q   <= '0;
      written_q      <= '0;
      even_valid_q   <= 1'b0;
      even_written_q <= 1'b0;
    end else begin
      if (push_i) push_index_q <= push_index_q + 1'b1;
      if (push_i && !push_index_q[0]) begin
        even_valid_q   <= 1'b1;
        even_written_q <= 1'b0;
      end else if (pair_write) begin
        even_valid_q <= 1'b0;
      end
      if (flush_write) even_written_q <= 1'b1;
      if (pair_write) written_q <= push_index_q + 1'b1;
      else if (flush_write) written_q <= push_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (push_i && !push_index_q[0]) even_data_q <= push_data_i;
    if (push_i) side_q[push_index_q[IndexW-2:0]] <= push_side_i;
  end

  // ========================================================================
  // RAM
  // ========================================================================

  logic                    ram_enable;
  logic                    ram_write;
  logic   [WordIndexW-1:0] ram_address;
  logic   [   2*DataW-1:0] ram_mask;
  logic   [   2*DataW-1:0] ram_wdata;
  logic   [   2*DataW-1:0] ram_rdata;
  index_t                  read_index_q;

  // A flushed even half is not written again with its partner
  always_comb begin
    ram_mask = '0;
    if (pair_write) begin
      ram_mask[DataW+:DataW] = '1;
      ram_mask[0+:DataW]     = {DataW{!even_written_q}};
    end else if (flush_write) begin
      ram_mask[0+:DataW] = '1;
    end
  end

  assign ram_write   = pair_write || flush_write;
  assign ram_read    = read_wanted && !ram_write;
  assign ram_enable  = ram_write || ram_read;
  assign ram_wdata   = {push_data_i, even_data_q};
  assign ram_address = ram_write ? push_index_q[IndexW-2:1] : read_index_q[IndexW-2:1];

  jsn_ram_sp #(
      .WIDTH(2 * DataW),
      .DEPTH(Words)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wmask(ram_mask),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ========================================================================
  // Read side
  // ========================================================================

  index_t                   unread;
  logic   [            1:0] read_beats;
  logic   [            1:0] arrive_beats_q;
  logic                     arrive_odd_q;
  logic   [     IndexW-2:0] arrive_slot_q;
  logic   [      DataW-1:0] queue_data_q   [QueueDepth];
  logic   [      SideW-1:0] queue_side_q   [QueueDepth];
  logic   [QueueIndexW-1:0] head_q;
  logic   [     CountW-1:0] count_q;
  logic   [QueueIndexW-1:0] tail;
  logic                     pop;

  assign unread = written_q - read_index_q;
  assign read_wanted = (unread != '0) &&
      ((32'(count_q) + 32'(arrive_beats_q) - 32'(pop)) <= ReadRoom);
  assign read_beats = (!read_index_q[0] && unread >= index_t'(2)) ? 2'd2 : 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q   <= '0;
      arrive_beats_q <= '0;
      arrive_odd_q   <= 1'b0;
      arrive_slot_q  <= '0;
    end else begin
      arrive_beats_q <= ram_read ? read_beats : 2'd0;
      if (ram_read) begin
        read_index_q  <= read_index_q + index_t'(read_beats);
        arrive_odd_q  <= read_index_q[0];
        arrive_slot_q <= read_index_q[IndexW-2:0];
      end
    end
  end

  // Head queue
  assign pop  = pop_i;
  assign tail = head_q + QueueIndexW'(count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + QueueIndexW'(pop);
      count_q <= count_q + CountW'(arrive_beats_q) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_beats_q != '0) begin
      queue_data_q[tail] <= arrive_odd_q ? ram_rdata[DataW+:DataW] : ram_rdata[0+:DataW];
      queue_side_q[tail] <= side_q[arrive_slot_q];
    end
    if (arrive_beats_q == 2'd2) begin
      queue_data_q[tail+1'b1] <= ram_rdata[DataW+:DataW];
      queue_side_q[tail+1'b1] <= side_q[arrive_slot_q+1'b1];
    end
  end

  // Beats arriving now are at the head from the next cycle
  assign out_count_o = count_q + CountW'(arrive_beats_q);
  assign out_data_o = queue_data_q[head_q];
  assign out_side_o = queue_side_q[head_q];

  // An even beat still to flush, a read the queue has room for, or a read
  // landing. Beats that wait for room in the queue need the pop first.
  assign busy_o = push_i || pop_i || (even_valid_q && !even_written_q) || read_wanted ||
      (arrive_beats_q != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((Depth & (Depth - 1)) == 0 && Depth >= 4)
    else $fatal(1, "jsn_ingest_stage: depth %0d unusable", Depth);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  // Beats still to be read from the RAM must not share a slot
  index_t popped;
  index_t held;
  index_t pending;
  index_t in_ram;
  assign popped  = read_index_q - index_t'(count_q) - index_t'(arrive_beats_q);
  assign held    = push_index_q - popped;
  assign pending = push_index_q - written_q;
  assign in_ram  = written_q - read_index_q;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> 32'(held) < Depth)
  else $error("jsn_ingest_stage: push with %0d beats held", held);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= QueueDepth)
  else $error("jsn_ingest_stage: head queue level %0d", count_q);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> count_q != '0)
  else $error("jsn_ingest_stage: pop of an empty head queue");

  a_ram_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ram_enable |-> busy_o)
  else $error("jsn_ingest_stage: RAM enabled while idle");

  a_written_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(in_ram) <= Depth && 32'(pending) <= 2 && 32'(held) <= Depth)
  else $error("jsn_ingest_stage: %0d beats pending, %0d in RAM", pending, in_ram);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
