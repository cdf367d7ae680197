// ==========================================================================
// jsn_report_rx_swq.sv : software receive queue of one report port
// ==========================================================================

module jsn_report_rx_swq
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg          = JsnCfgDefault,
    parameter type      swq_status_t = jsn_pkg::swq_status_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          beat_valid_i,
    input  logic                          beat_last_i,
    input  logic                          beat_user_i,
    input  logic        [EgressKeepW-1:0] beat_keep_i,
    input  logic        [EgressDataW-1:0] beat_data_i,
    input  logic                          discard_i,
    output logic                          stored_o,
    output logic                          dropped_o,
    output swq_status_t                   status_o,
    input  logic                          read_i,
    input  logic        [            9:0] word_i,
    output logic                          data_valid_o,
    output logic        [           31:0] data_o,
    input  logic                          pop_i,
    output logic                          active_o
);

  // ========================================================================
  // Sizes
  // ========================================================================

  localparam int unsigned LaneCount = EgressKeepW;
  localparam int unsigned LaneBits = $clog2(LaneCount);
  localparam int unsigned Beats = Cfg.swq_bytes / LaneCount;
  localparam int unsigned AddrW = $clog2(Beats);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned KeepCountW = $clog2(LaneCount + 1);
  localparam int unsigned WordLanes = EgressDataW / 32;
  localparam int unsigned WordLaneW = $clog2(WordLanes);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  // The occupied beats of a frame follow from its length, plus one for a
  // last beat that held no byte
  typedef struct packed {
    logic            user;
    logic            empty_tail;
    logic [LenW-1:0] length;
  } entry_t;

  // ========================================================================
  // Beat delay
  // ========================================================================

  // Beats reach the buffer one cycle late, so the previous frame's
  // decision has moved the commit pointer before the next frame starts.
  logic                     held_valid_q;
  logic                     held_last_q;
  logic                     held_user_q;
  logic                     held_first_q;
  logic   [EgressKeepW-1:0] held_keep_q;
  logic   [EgressDataW-1:0] held_data_q;
  count_t                   held_count_q;
  count_t                   frame_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q  <= 1'b0;
      held_last_q   <= 1'b0;
      held_user_q   <= 1'b0;
      held_first_q  <= 1'b0;
      held_keep_q   <= '0;
      held_count_q  <= '0;
      frame_beats_q <= '0;
    end else begin
      held_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        held_last_q  <= beat_last_i;
        held_user_q  <= beat_user_i;
        held_first_q <= (frame_beats_q == '0);
        held_count_q <= (frame_beats_q == '1) ? frame_beats_q : frame_beats_q + 1'b1;
        if (beat_last_i) begin
          held_keep_q   <= beat_keep_i;
          frame_beats_q <= '0;
        end else if (frame_beats_q != '1) begin
          frame_beats_q <= frame_beats_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) held_data_q <= beat_data_i;
  end

  // ========================================================================
  // Frame writer
  // ========================================================================

  ptr_t   head_ptr_q;
  ptr_t   commit_ptr_q;
  ptr_t   write_ptr_q;
  ptr_t   write_addr;
  ptr_t   used;
  count_t free_beats;
  logic   fits_q;
  logic   frame_fits;
  logic   write_beat;
  logic   frame_end;
  logic   store;

  assign used       = commit_ptr_q - head_ptr_q;
  assign free_beats = count_t'(Beats) - count_t'(used);

  // Free space only grows while a frame is written, so a frame that missed
  // one beat stays dropped
  assign frame_fits = (held_count_q <= free_beats) && (held_first_q || fits_q);
  assign write_beat = held_valid_q && frame_fits;
  assign write_addr = held_first_q ? commit_ptr_q : write_ptr_q;

  assign frame_end  = held_valid_q && held_last_q;
  assign store      = frame_end && !discard_i && frame_fits;
  assign stored_o   = store;
  assign dropped_o  = frame_end && !discard_i && !frame_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      fits_q      <= 1'b0;
    end else if (held_valid_q) begin
      write_ptr_q <= write_addr + 1'b1;
      fits_q      <= frame_fits;
    end
  end

  // ========================================================================
  // Frame buffer
  // ========================================================================

  logic                   read_ram;
  logic [      AddrW-1:0] read_addr;
  logic [EgressDataW-1:0] ram_data;

  jsn_ram_1r1w #(
      .WIDTH(EgressDataW),
      .DEPTH(Beats)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write_beat),
      .wr_addr(write_addr[AddrW-1:0]),
      .wr_mask({EgressDataW{1'b1}}),
      .wr_data(held_data_q),
      .rd_en  (read_ram),
      .rd_addr(read_addr),
      .rd_data(ram_data)
  );

  // ========================================================================
  // Length FIFO
  // ========================================================================

  entry_t                         entry_in;
  entry_t                         head_entry;
  logic                           entry_ready;
  logic                           entry_valid;
  logic                           pop;
  logic   [       KeepCountW-1:0] keep_count;
  logic   [             PtrW-1:0] head_beats;
  logic   [$clog2(Beats + 1)-1:0] frames;

  always_comb begin
    keep_count = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      keep_count = keep_count + KeepCountW'(held_keep_q[lane]);
    end
  end

  assign entry_in.user = held_user_q;
  assign entry_in.empty_tail = (keep_count == '0);
  assign entry_in.length = (LenW'(held_count_q - 1'b1) << LaneBits) + LenW'(keep_count);

  jsn_fifo #(
      .T           (entry_t),
      .DEPTH       (Beats),
      .FALL_THROUGH(1'b1)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store),
      .in_ready (entry_ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(pop_i),
      .out_data (head_entry),
      .level    (frames)
  );

  assign pop = pop_i && entry_valid;
  assign head_beats = PtrW'(head_entry.length >> LaneBits) +
      PtrW'(|head_entry.length[LaneBits-1:0]) + PtrW'(head_entry.empty_tail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q   <= '0;
      commit_ptr_q <= '0;
    end else begin
      if (pop) head_ptr_q <= head_ptr_q + head_beats;
      if (store) commit_ptr_q <= write_addr + 1'b1;
    end
  end

  always_comb begin
    status_o             = '0;
    status_o.frames      = 8'(frames);
    status_o.head_error  = entry_valid && head_entry.user;
    status_o.head_length = entry_valid ? head_entry.length : '0;
  end

  // ========================================================================
  // Read port
  // ========================================================================

  logic [          3:0] byte_valid;
  logic                 read_q;
  logic [WordLaneW-1:0] lane_q;
  logic [          3:0] byte_valid_q;
  logic [         31:0] lane_data;

  // Bytes at or beyond the frame length read as zero
  for (genvar index = 0; index < 4; index++) begin : g_byte
    assign byte_valid[index] = entry_valid && (LenW'({word_i, 2'(index)}) < head_entry.length);
    assign lane_data[8*index+:8] = byte_valid_q[index] ? ram_data[32*lane_q+8*index+:8] : '0;
  end

  assign read_ram  = read_i && byte_valid[0];
  assign read_addr = head_ptr_q[AddrW-1:0] + AddrW'(word_i >> WordLaneW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      data_valid_o <= 1'b0;
      lane_q       <= '0;
      byte_valid_q <= '0;
    end else begin
      read_q       <= read_i;
      data_valid_o <= read_q;
      if (read_i) begin
        lane_q       <= word_i[WordLaneW-1:0];
        byte_valid_q <= byte_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) data_o <= lane_data;
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // The held beat, the read pipeline and the inputs that change the queue.
  // An idle queue with frames in it keeps nothing open.
  assign active_o = beat_valid_i || held_valid_q || read_i || read_q || data_valid_o || pop_i;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Beats * LaneCount == Cfg.swq_bytes && Beats > 1)
    else $fatal(1, "jsn_report_rx_swq: %0d bytes is not a whole number of beats", Cfg.swq_bytes);
    assert (Cfg.swq_bytes <= 4096 && $bits(status_o.frames) >= $clog2(Beats + 1))
    else $fatal(1, "jsn_report_rx_swq: %0d bytes exceed the 4 KB window", Cfg.swq_bytes);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) <= Beats)
  else $error("jsn_report_rx_swq: %0d beats in use of %0d", used, Beats);

  a_frames_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) (frames == '0) == (used == '0))
  else $error("jsn_report_rx_swq: frame count and used space disagree");

  a_write_in_free_space :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_beat |-> ptr_t'(write_addr - commit_ptr_q) < ptr_t'(free_beats))
  else $error("jsn_report_rx_swq: write outside the free space");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_beat && read_ram |-> write_addr[AddrW-1:0] != read_addr)
  else $error("jsn_report_rx_swq: read and write of one beat in one cycle");

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> entry_ready)
  else $error("jsn_report_rx_swq: length FIFO full at a store");

  a_pop_empty_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i && !entry_valid |=> $stable(
      head_ptr_q
  ) && ($stable(
      frames
  ) || $past(
      store
  )))
  else $error("jsn_report_rx_swq: pop of an empty queue changed it");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> ##2 data_valid_o)
  else $error("jsn_report_rx_swq: read answer not two cycles later");

  a_ram_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !active_o |-> !write_beat && !read_ram)
  else $error("jsn_report_rx_swq: buffer enabled while idle");

  a_head_occupies :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> (head_beats != '0) && (head_beats <= used))
  else $error("jsn_report_rx_swq: oldest frame occupies %0d of %0d beats", head_beats, used);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
