// ==========================================================================
// jsn_pacer_wheel.sv : timing wheel of per-bucket stream lists
// ==========================================================================

module jsn_pacer_wheel
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic               clk,
    input logic               rst_n,
    input logic [BucketW-1:0] now_bucket_i,

    // Insert, always taken
    input logic          insert_valid_i,
    input wheel_insert_t insert_i,
    input logic          insert_behind_i,

    // Release, always taken
    output logic               release_valid_o,
    output logic [StreamW-1:0] release_stream_o,
    output logic [   KeyW-1:0] release_key_o,

    // Occupancy for the phase search
    output logic [      BucketW-1:0]                      cur_o,
    output logic [Cfg.num_ports-1:0][Cfg.wheel_slots-1:0] occupancy_o,

    output logic busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned Slots = Cfg.wheel_slots;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  typedef struct packed {
    logic               next_valid;
    logic [StreamW-1:0] next;
    logic [BucketW-1:0] tag;
    logic [KeyW-1:0]    key;
    logic [PortW-1:0]   port;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef enum logic [1:0] {
    WheelNone,
    WheelInsert,
    WheelDetach
  } wheel_op_e;

  // Operation pipeline
  wheel_op_e                    op0;
  wheel_insert_t                insert0;
  logic          [SlotIdxW-1:0] slot0;
  logic                         immediate0;
  wheel_op_e                    op1;
  wheel_insert_t                insert1;
  logic          [SlotIdxW-1:0] slot1;
  logic          [ BucketW-1:0] bucket1;
  logic                         last_write_valid;
  logic          [SlotIdxW-1:0] last_write_slot;
  logic          [ StreamW-1:0] last_write_stream;
  logic          [ StreamW-1:0] head_rd_data;
  logic          [ StreamW-1:0] old_head;
  logic                         head_read;
  logic                         slot1_occupied;

  // Current bucket
  logic                         wheel_empty;
  logic          [ BucketW-1:0] cur;
  logic          [ BucketW-1:0] last;
  logic          [ BucketW-1:0] cur_live;
  logic          [ BucketW-1:0] now_bucket;
  logic                         detach_due;
  logic                         slot_cur_empty;

  // Occupancy per port
  logic          [   Slots-1:0] occupancy         [NumPorts];
  logic          [   Slots-1:0] occupied_any;

  // Walker
  logic                         walk_data_valid;
  logic          [ StreamW-1:0] walk_stream;
  logic          [ BucketW-1:0] walk_bucket;
  entry_t                       walk_entry;
  logic                         out_valid;
  logic          [ StreamW-1:0] out_stream;
  logic          [ BucketW-1:0] out_tag;
  logic          [    KeyW-1:0] out_key;
  logic          [   PortW-1:0] out_port;
  logic                         out_due;
  logic                         out_taken;
  logic                         out_free;
  logic                         walk_idle;
  logic                         walk_read;
  logic          [  IndexW-1:0] walk_read_stream;
  logic                         reinsert_valid;
  logic                         walker_release;

  // Entry table
  logic                         entry_wr_en;
  entry_t                       entry_wr_data;

  // ========================================================================
  // Current bucket
  // ========================================================================

  always_comb begin
    occupied_any = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      occupied_any = occupied_any | occupancy[port];
    end
  end

  // An empty wheel has detached every bucket up to now. Its position is
  // taken from the cycle counter, because the clock may have been stopped
  // for any time since the last detach.
  //
  // The current bucket is never more than one past the counter's bucket,
  // because it advances only by due detaches or to the bucket after the
  // counter's. A bucket is therefore due whenever the counter's bucket
  // differs from the last one detached (last, always cur less one), which
  // an equality gives faster than a subtraction.
  assign wheel_empty = !(|occupied_any) && (op1 == WheelNone) && !walk_data_valid && !out_valid;
  assign now_bucket = now_bucket_i;
  assign cur_live = wheel_empty ? now_bucket + 1'b1 : cur;
  assign detach_due = !wheel_empty && (now_bucket != last);

  // A slot written by the insert in stage 1 is not empty yet in the flops
  assign slot_cur_empty = !occupied_any[SlotIdxW'(cur)]
                       && !(op1 == WheelInsert && slot1 == SlotIdxW'(cur));

  // ========================================================================
  // Stage 0: one operation per cycle
  // ========================================================================

  // New inserts go first so the scheduler never waits, then re-inserts from
  // the walker, then the next bucket. A new insert at or behind the current
  // bucket is released at once.
  assign walk_idle = !walk_data_valid && !out_valid && (op1 != WheelDetach);

  always_comb begin
    logic signed [BucketW-1:0] insert_distance;
    op0             = WheelNone;
    insert0         = insert_i;
    immediate0      = 1'b0;
    reinsert_valid  = 1'b0;
    insert_distance = '0;

    if (insert_valid_i) begin
      // An empty wheel releases a tag up to the counter's bucket, which
      // comes precomputed with the insert so that the counter input stays
      // off the release
      insert_distance = insert_i.tag - cur;
      immediate0      = wheel_empty ? insert_behind_i : insert_distance[BucketW-1];
      op0             = immediate0 ? WheelNone : WheelInsert;
    end else if (out_valid && !out_due) begin
      reinsert_valid = 1'b1;
      op0            = WheelInsert;
      insert0.stream = out_stream;
      insert0.tag    = out_tag;
      insert0.key    = out_key;
      insert0.port   = out_port;
    end else if (detach_due && walk_idle) begin
      op0 = WheelDetach;
    end
  end

  // The slot follows from the candidates in priority order, so the due
  // compare on the counter enables the head read but does not steer it
  always_comb begin
    if (insert_valid_i) slot0 = SlotIdxW'(insert_i.tag);
    else if (out_valid && !out_due) slot0 = SlotIdxW'(out_tag);
    else slot0 = SlotIdxW'(cur);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur  <= '0;
      last <= '1;
    end else if (op0 == WheelDetach) begin
      cur  <= cur + 1'b1;
      last <= cur;
    end else if (wheel_empty && op0 == WheelInsert) begin
      cur  <= cur_live;
      last <= now_bucket;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1     <= WheelNone;
      insert1 <= '0;
      slot1   <= '0;
      bucket1 <= '0;
    end else begin
      op1     <= (op0 == WheelDetach && slot_cur_empty) ? WheelNone : op0;
      insert1 <= insert0;
      slot1   <= slot0;
      bucket1 <= cur;
    end
  end

  // ========================================================================
  // List heads
  // ========================================================================

  // A read of the slot written in this cycle is left out, because the
  // macro's result is undefined and the written head is forwarded below.
  assign head_read = (op0 == WheelInsert || (op0 == WheelDetach && !slot_cur_empty))
                  && !(op1 == WheelInsert && slot1 == slot0);

  jsn_ram_1r1w #(
      .WIDTH(StreamW),
      .DEPTH(Slots)
  ) u_head (
      .clk    (clk),
      .wr_en  (op1 == WheelInsert),
      .wr_addr(slot1),
      .wr_mask({StreamW{1'b1}}),
      .wr_data(insert1.stream),
      .rd_en  (head_read),
      .rd_addr(slot0),
      .rd_data(head_rd_data)
  );

  // The head written in the cycle of the read is not in the RAM data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid  <= 1'b0;
      last_write_slot   <= '0;
      last_write_stream <= '0;
    end else begin
      last_write_valid  <= (op1 == WheelInsert);
      last_write_slot   <= slot1;
      last_write_stream <= insert1.stream;
    end
  end

  assign old_head       = (last_write_valid && last_write_slot == slot1) ? last_write_stream
                        : head_rd_data;
  assign slot1_occupied = occupied_any[slot1];

  // ========================================================================
  // Stage 1: link the entry or detach the list
  // ========================================================================

  assign entry_wr_en = (op1 == WheelInsert);
  assign entry_wr_data.next_valid = slot1_occupied;
  assign entry_wr_data.next = old_head;
  assign entry_wr_data.tag = insert1.tag;
  assign entry_wr_data.key = insert1.key;
  assign entry_wr_data.port = insert1.port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) occupancy[port] <= '0;
    end else if (op1 == WheelInsert) begin
      occupancy[insert1.port][slot1] <= 1'b1;
    end else if (op1 == WheelDetach) begin
      for (int unsigned port = 0; port < NumPorts; port++) occupancy[port][slot1] <= 1'b0;
    end
  end

  // ========================================================================
  // Entries
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(NumStreams)
  ) u_entry (
      .clk    (clk),
      .wr_en  (entry_wr_en),
      .wr_addr(IndexW'(insert1.stream)),
      .wr_mask({EntryW{1'b1}}),
      .wr_data(entry_wr_data),
      .rd_en  (walk_read),
      .rd_addr(walk_read_stream),
      .rd_data(walk_entry)
  );

  // ========================================================================
  // Walker
  // ========================================================================

  // One entry per cycle. The RAM holds its data while the output register
  // waits, so the walk simply pauses.
  assign out_due        = !($signed(walk_bucket - out_tag) < 0);
  assign walker_release = out_valid && out_due && !(insert_valid_i && immediate0);
  assign out_taken      = walker_release || reinsert_valid;
  assign out_free       = !out_valid || out_taken;

  always_comb begin
    walk_read        = 1'b0;
    walk_read_stream = IndexW'(old_head);
    if (op1 == WheelDetach && slot1_occupied) begin
      walk_read        = 1'b1;
      walk_read_stream = IndexW'(old_head);
    end else if (walk_data_valid && out_free && walk_entry.next_valid) begin
      walk_read        = 1'b1;
      walk_read_stream = IndexW'(walk_entry.next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_data_valid <= 1'b0;
      walk_stream     <= '0;
      walk_bucket     <= '0;
      out_valid       <= 1'b0;
      out_stream      <= '0;
      out_tag         <= '0;
      out_key         <= '0;
      out_port        <= '0;
    end else begin
      if (out_taken) out_valid <= 1'b0;

      if (op1 == WheelDetach && slot1_occupied) begin
        walk_data_valid <= 1'b1;
        walk_stream     <= old_head;
        walk_bucket     <= bucket1;
      end else if (walk_data_valid && out_free) begin
        out_valid       <= 1'b1;
        out_stream      <= walk_stream;
        out_tag         <= walk_entry.tag;
        out_key         <= walk_entry.key;
        out_port        <= walk_entry.port;
        walk_data_valid <= walk_entry.next_valid;
        walk_stream     <= walk_entry.next;
      end
    end
  end

  // ========================================================================
  // Release
  // ========================================================================

  always_comb begin
    release_valid_o  = 1'b0;
    release_stream_o = out_stream;
    release_key_o    = out_key;
    if (insert_valid_i && immediate0) begin
      release_valid_o  = 1'b1;
      release_stream_o = insert_i.stream;
      release_key_o    = insert_i.key;
    end else if (walker_release) begin
      release_valid_o = 1'b1;
    end
  end

  assign cur_o = cur_live;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) occupancy_o[port] = occupancy[port];
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // A wheel that holds only future buckets waits with its clock stopped
  // until the cycle counter reaches the next one
  assign busy_o = detach_due || (op1 != WheelNone) || walk_data_valid || out_valid
               || last_write_valid;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_ram_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_read || entry_wr_en || walk_read |-> busy_o || insert_valid_i)
  else $error("jsn_pacer_wheel: RAM enabled while the wheel is idle");

  a_walker_not_clobbered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (op1 == WheelDetach && slot1_occupied) |-> !walk_data_valid && !out_valid)
  else $error("jsn_pacer_wheel: list detached while the walker is busy");

  // The wrap count of the counter follows one cycle late, so the first
  // bucket after a wrap of the cycle counter is left out
  localparam int unsigned CycleBucketW = 32 - BucketShift;

  a_cur_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !wheel_empty && now_bucket[CycleBucketW-1:0] != '0 |-> !($signed(
      now_bucket - last
  ) < 0) && last + 1'b1 == cur)
  else $error("jsn_pacer_wheel: current bucket more than one past the counter");

  a_reinsert_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) reinsert_valid |-> !($signed(
      out_tag - cur
  ) < 0))
  else $error("jsn_pacer_wheel: walker re-inserts an entry that is due");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
