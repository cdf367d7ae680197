// ==========================================================================
// jsn_bufmgr_walk.sv : parity group timeout walk and tick RAM
// ==========================================================================

module jsn_bufmgr_walk
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 128,
    parameter  int unsigned TimeoutW    = 24,
    localparam int unsigned IndexW      = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 tick_i,
    input  logic          [     TickW-1:0]       ticks_i,
    input  logic          [  TimeoutW-1:0]       timeout_i,
    input  logic                                 timeout_write_i,
    // Slots with an open group whose members have all departed
    input  logic          [NUM_STREAMS-1:0][PathSlots-1:0] quiet_i,
    input  logic                                 group_open_i,
    input  logic                                 member_departed_i,
    // Member grant in stage 4, with its tick
    input  logic                                 member_i,
    input  logic          [    IndexW-1:0]       member_stream_i,
    input  logic                                 member_slot_i,
    input  logic          [     TickW-1:0]       member_tick_i,
    // Slots that stage 4 touches by a member grant or a close
    input  logic                                 touch_valid_i,
    input  logic          [    IndexW-1:0]       touch_stream_i,
    input  logic          [ PathSlots-1:0]       touch_slots_i,
    // Timeout close request to the arbiter
    output logic                                 close_valid_o,
    output logic          [   StreamW-1:0]       close_stream_o,
    output logic          [ PathSlots-1:0]       close_mask_o,
    input  logic                                 close_take_i,
    output logic                                 read_o,
    output logic                                 busy_o
);

  localparam int unsigned Streams = NUM_STREAMS;

  logic [           IndexW-1:0] walk_q;
  logic                         walk_wanted;
  logic                         walk_collide;
  logic                         walk_read;
  logic                         eval_valid_q;
  logic [           IndexW-1:0] eval_stream_q;
  logic [PathSlots*TickW-1:0]   tick_read;
  logic [PathSlots*TickW-1:0]   tick_write_mask;
  logic [        PathSlots-1:0] eval_due;
  logic                         candidate;
  logic                         hold_free;
  logic                         rewind;
  logic                         hold_q;
  logic [           IndexW-1:0] hold_stream_q;
  logic [        PathSlots-1:0] hold_mask_q;
  logic [        PathSlots-1:0] hold_live;
  logic [             IndexW:0] sweep_q;
  logic                         sweep_start;
  logic                         sweeping;
  logic                         walk_step;

  function automatic logic [PathSlots-1:0] touched(input logic [IndexW-1:0] stream);
    return (touch_valid_i && (touch_stream_i == stream)) ? touch_slots_i : '0;
  endfunction

  // ========================================================================
  // Walk
  // ========================================================================

  // The walk visits one stream per cycle. Only a stream with an open group
  // whose members have all departed reads its grant ticks. A candidate
  // found while the close request is still held sends the walk back to it.
  //
  // A group can only become due at a tick, at the departure of a member or
  // at a GROUP_TIMEOUT write, so each of these starts one sweep over every
  // stream and the walk rests in between. A tick starts a sweep only while
  // a group is open, so an idle block leaves the walk and its RAM alone.
  assign sweep_start = ((timeout_i != '0) && ((tick_i && group_open_i) || member_departed_i)) ||
      timeout_write_i;
  assign sweeping = (sweep_q != '0) && (timeout_i != '0);

  assign tick_write_mask = member_slot_i ? {{TickW{1'b1}}, {TickW{1'b0}}} :
                                              {{TickW{1'b0}}, {TickW{1'b1}}};

  jsn_ram_1r1w #(
      .WIDTH(PathSlots * TickW),
      .DEPTH(Streams)
  ) u_tick_ram (
      .clk    (clk),
      .wr_en  (member_i),
      .wr_addr(member_stream_i),
      .wr_mask(tick_write_mask),
      .wr_data({member_tick_i, member_tick_i}),
      .rd_en  (walk_read),
      .rd_addr(walk_q),
      .rd_data(tick_read)
  );

  always_comb begin
    walk_wanted = 1'b0;
    for (int slot = 0; slot < PathSlots; slot++) begin
      if (quiet_i[walk_q][slot]) walk_wanted = 1'b1;
    end
    walk_wanted = walk_wanted && (timeout_i != '0);
  end

  assign walk_collide = member_i && (member_stream_i == walk_q);
  assign walk_read = sweeping && walk_wanted && !walk_collide && !rewind;

  always_comb begin
    logic [PathSlots-1:0] busy_slots;
    busy_slots = touched(eval_stream_q);
    for (int slot = 0; slot < PathSlots; slot++) begin
      eval_due[slot] = quiet_i[eval_stream_q][slot] && !busy_slots[slot] &&
          ((ticks_i - tick_read[slot*TickW+:TickW]) >= TickW'(timeout_i));
    end
  end

  assign candidate = eval_valid_q && (eval_due != '0) && (timeout_i != '0);
  assign hold_free = !hold_q || close_take_i;
  assign rewind = candidate && !hold_free;

  assign walk_step = !rewind && !walk_collide && sweeping;

  // A rewind gives the sweep one more visit, which covers the stream it
  // goes back to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= '0;
      eval_valid_q  <= 1'b0;
      eval_stream_q <= '0;
      sweep_q       <= '0;
    end else begin
      eval_valid_q <= walk_read;
      if (walk_read) eval_stream_q <= walk_q;
      if (rewind) begin
        walk_q <= eval_stream_q;
      end else if (walk_step) begin
        walk_q <= (32'(walk_q) == Streams - 1) ? '0 : walk_q + 1'b1;
      end

      if (sweep_start) begin
        sweep_q <= (IndexW + 1)'(Streams);
      end else if (timeout_i == '0) begin
        sweep_q <= '0;
      end else if (rewind) begin
        if (32'(sweep_q) < Streams) sweep_q <= sweep_q + 1'b1;
      end else if (walk_step) begin
        sweep_q <= sweep_q - 1'b1;
      end
    end
  end

  // The held request loses every slot that a later grant or close touches
  assign hold_live = hold_mask_q & ~touched(hold_stream_q);
  assign close_valid_o = hold_q && (hold_live != '0);
  assign close_stream_o = StreamW'(hold_stream_q);
  assign read_o = walk_read;
  assign close_mask_o = hold_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q        <= 1'b0;
      hold_stream_q <= '0;
      hold_mask_q   <= '0;
    end else if (candidate && hold_free) begin
      hold_q        <= 1'b1;
      hold_stream_q <= eval_stream_q;
      hold_mask_q   <= eval_due;
    end else if (close_take_i || (hold_live == '0)) begin
      hold_q      <= 1'b0;
      hold_mask_q <= '0;
    end else begin
      hold_mask_q <= hold_live;
    end
  end

  assign busy_o = sweep_start || sweeping || eval_valid_q || hold_q;

endmodule
