// ==========================================================================
// jsn_fifo_ram.sv : RAM-backed FIFO with output prefetch
// ==========================================================================

module jsn_fifo_ram #(
    parameter  type T          = logic             [63:0],
    parameter  int  DEPTH      = 128,
    localparam int  LevelWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  T                      in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output T                      out_data,
    output logic [LevelWidth-1:0] level
);

  localparam int Width = $bits(T);
  localparam int PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int PrefetchDepth = 3;
  localparam int PrefetchWidth = $clog2(PrefetchDepth + 1);

  localparam logic [PtrWidth-1:0] Last = PtrWidth'(DEPTH - 1);

  logic                     push;
  logic                     pop;
  logic [   LevelWidth-1:0] level_next;
  logic [   LevelWidth-1:0] ram_count;
  logic [     PtrWidth-1:0] wr_ptr;
  logic [     PtrWidth-1:0] rd_ptr;
  logic                     ram_write;
  logic                     ram_read;
  logic                     read_in_flight;
  logic [        Width-1:0] ram_rd_data;
  logic                     bypass;
  logic                     prefetch_valid;
  logic                     prefetch_ready;
  T                         prefetch_data;
  logic [PrefetchWidth-1:0] prefetch_level;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ========================================================================
  // Level and input ready
  // ========================================================================

  always_comb begin
    level_next = level;
    if (push && !pop) level_next = level + 1'b1;
    if (pop && !push) level_next = level - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level    <= '0;
      in_ready <= 1'b0;
    end else begin
      level    <= level_next;
      in_ready <= (level_next != LevelWidth'(DEPTH));
    end
  end

  // ========================================================================
  // RAM pointers and read credit
  // ========================================================================

  // A push skips the RAM while the RAM is empty and no read is in flight,
  // which keeps order and leaves a lightly used FIFO off the macro.
  assign bypass = push && (ram_count == '0) && !read_in_flight && prefetch_ready;
  assign ram_write = push && !bypass;

  // Prefetch slots count the read in flight, so landing data always fits
  assign ram_read = (ram_count != '0) &&
      ((PrefetchWidth'(prefetch_level) + PrefetchWidth'(read_in_flight)) <
       PrefetchWidth'(PrefetchDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr         <= '0;
      rd_ptr         <= '0;
      ram_count      <= '0;
      read_in_flight <= 1'b0;
    end else begin
      if (ram_write) wr_ptr <= (wr_ptr == Last) ? '0 : wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= (rd_ptr == Last) ? '0 : rd_ptr + 1'b1;
      if (ram_write && !ram_read) ram_count <= ram_count + 1'b1;
      if (ram_read && !ram_write) ram_count <= ram_count - 1'b1;
      read_in_flight <= ram_read;
    end
  end

  // ========================================================================
  // Storage
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(Width),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr),
      .wr_mask({Width{1'b1}}),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

  // ========================================================================
  // Output prefetch
  // ========================================================================

  assign prefetch_valid = read_in_flight || bypass;
  assign prefetch_data  = read_in_flight ? T'(ram_rd_data) : in_data;

  jsn_fifo #(
      .T           (T),
      .DEPTH       (PrefetchDepth),
      .FALL_THROUGH(1'b1)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefetch_valid),
      .in_ready (prefetch_ready),
      .in_data  (prefetch_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (prefetch_level)
  );

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (level == LevelWidth'(DEPTH)) |-> !push)
  else $error("jsn_fifo_ram: push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (level == '0) |-> !pop)
  else $error("jsn_fifo_ram: pop while empty");

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH)
  else $error("jsn_fifo_ram: level %0d beyond depth %0d", level, DEPTH);

  a_level_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(level) == int'(ram_count) + int'(read_in_flight) + int'(prefetch_level))
  else $error("jsn_fifo_ram: level disagrees with the entries held");

  a_landing_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_in_flight |-> prefetch_ready)
  else $error("jsn_fifo_ram: read data landed on a full prefetch buffer");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && ram_read |-> wr_ptr != rd_ptr)
  else $error("jsn_fifo_ram: read and write of one address in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
