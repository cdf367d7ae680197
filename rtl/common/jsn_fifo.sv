// ==========================================================================
// jsn_fifo.sv : synchronous flop FIFO with level output
// ==========================================================================

module jsn_fifo #(
    parameter  type T            = logic             [7:0],
    parameter  int  DEPTH        = 4,
    parameter  bit  FALL_THROUGH = 1'b1,
    localparam int  LevelWidth   = $clog2(DEPTH + 1)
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

  // Both modes show a pushed entry in the cycle after the push. The
  // registered mode drives out_data from a flop instead of the read mux.
  // in_ready is registered, so a full FIFO takes no push even when popped.

  logic                  push;
  logic                  pop;
  logic [LevelWidth-1:0] level_next;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ========================================================================
  // Level and flags
  // ========================================================================

  always_comb begin
    level_next = level;
    if (push && !pop) level_next = level + 1'b1;
    if (pop && !push) level_next = level - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level     <= '0;
      in_ready  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      level     <= level_next;
      in_ready  <= (level_next != LevelWidth'(DEPTH));
      out_valid <= (level_next != '0);
    end
  end

  if (FALL_THROUGH) begin : g_fall_through

    // ======================================================================
    // Fall-through storage
    // ======================================================================

    localparam int PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam logic [PtrWidth-1:0] Last = PtrWidth'(DEPTH - 1);

    T                    memory [DEPTH];
    logic [PtrWidth-1:0] wr_ptr;
    logic [PtrWidth-1:0] rd_ptr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push) wr_ptr <= (wr_ptr == Last) ? '0 : wr_ptr + 1'b1;
        if (pop) rd_ptr <= (rd_ptr == Last) ? '0 : rd_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push) memory[wr_ptr] <= in_data;
    end

    assign out_data = memory[rd_ptr];

  end else begin : g_registered

    // ======================================================================
    // Output register and backing storage
    // ======================================================================

    logic load_head;
    logic store_empty;
    logic bypass;
    T     head;

    // Storage holds every entry behind the head
    assign load_head   = !out_valid || pop;
    assign store_empty = (level == LevelWidth'(out_valid));
    assign bypass      = push && load_head && store_empty;

    if (DEPTH > 1) begin : g_store
      localparam int StoreDepth = DEPTH - 1;
      localparam int PtrWidth = (StoreDepth > 1) ? $clog2(StoreDepth) : 1;
      localparam logic [PtrWidth-1:0] Last = PtrWidth'(StoreDepth - 1);

      T                    memory     [StoreDepth];
      logic [PtrWidth-1:0] wr_ptr;
      logic [PtrWidth-1:0] rd_ptr;
      logic                store_push;
      logic                store_pop;

      assign store_push = push && !bypass;
      assign store_pop  = load_head && !store_empty;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= '0;
          rd_ptr <= '0;
        end else begin
          if (store_push) wr_ptr <= (wr_ptr == Last) ? '0 : wr_ptr + 1'b1;
          if (store_pop) rd_ptr <= (rd_ptr == Last) ? '0 : rd_ptr + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (store_push) memory[wr_ptr] <= in_data;
        if (store_pop) head <= memory[rd_ptr];
        else if (bypass) head <= in_data;
      end
    end else begin : g_head_only
      always_ff @(posedge clk) begin
        if (bypass) head <= in_data;
      end
    end

    assign out_data = head;
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (level == LevelWidth'(DEPTH)) |-> !push)
  else $error("jsn_fifo: push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (level == '0) |-> !pop)
  else $error("jsn_fifo: pop while empty");

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH)
  else $error("jsn_fifo: level %0d beyond depth %0d", level, DEPTH);

  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0))
  else $error("jsn_fifo: out_valid disagrees with level");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("jsn_fifo: output changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
