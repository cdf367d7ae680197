// ==========================================================================
// jsn_bufmgr_cfg.sv : per-stream ring configuration store
// ==========================================================================

module jsn_bufmgr_cfg
  import jsn_pkg::*;
  import jsn_bufmgr_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 128,
    localparam int unsigned IndexW      = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     cfg_wr_valid_i,
    input  cfg_write_t               cfg_wr_i,
    input  logic                     rd_en_i,
    input  logic       [ IndexW-1:0] rd_stream_i,
    output ring_cfg_t                ring_o,
    output logic                     write_o,
    // NEXT_SEQ writes go to the pointer table through the pipeline
    output logic                     seq_valid_o,
    output logic       [StreamW-1:0] seq_stream_o,
    output logic       [   SeqW-1:0] seq_value_o,
    // A queued write waits for the next edge
    output logic                     busy_o
);

  localparam int unsigned Streams = NUM_STREAMS;
  localparam int unsigned CfgW = $bits(ring_cfg_t);

  typedef struct packed {
    logic [IndexW-1:0] stream;
    ring_cfg_t         mask;
    ring_cfg_t         data;
  } cfg_update_t;

  logic                      decode_hit;
  logic        [StreamW-1:0] decode_stream;
  logic        [        5:0] decode_offset;
  cfg_update_t               update;
  logic                      push;
  logic                      queue_valid;
  logic                      queue_ready;
  cfg_update_t               queue_entry    [2];
  cfg_update_t               queue_head;
  logic        [        1:0] queue_level;
  logic        [Streams-1:0] written_q;
  logic                      write;
  ring_cfg_t                 write_data;
  ring_cfg_t                 write_mask;
  logic                      read_written_q;
  ring_cfg_t                 ram_data;

  // ========================================================================
  // Address decode
  // ========================================================================

  assign decode_stream = cfg_wr_i.addr[12:6];
  assign decode_offset = cfg_wr_i.addr[5:0];
  assign decode_hit    = cfg_wr_valid_i && (cfg_wr_i.addr[ApbAddrW-1:13] == RegStreamBase[ApbAddrW-1:13])
                         && (32'(decode_stream) < Streams);

  always_comb begin
    update        = '0;
    update.stream = IndexW'(decode_stream);
    unique case (decode_offset)
      StrRingBaseLo: begin
        update.mask.base[25:0] = '1;
        update.data.base[25:0] = cfg_wr_i.data[31:6];
      end
      StrRingBaseHi: begin
        update.mask.base[BaseW-1:26] = '1;
        update.data.base[BaseW-1:26] = cfg_wr_i.data[BaseW-27:0];
      end
      StrRingSlots: begin
        update.mask.slots_log2 = '1;
        update.data.slots_log2 = cfg_wr_i.data[SlotsLog2W-1:0];
      end
      StrRingStride: begin
        update.mask.stride = '1;
        update.data.stride = cfg_wr_i.data[StrideW-1:0];
      end
      StrRetention: begin
        update.mask.retention = '1;
        update.mask.quantum   = '1;
        update.data.retention = cfg_wr_i.data[RetentionW-1:0];
        update.data.quantum   = retention_quantum(cfg_wr_i.data[RetentionW-1:0]);
      end
      default: begin
      end
    endcase
  end

  // ========================================================================
  // Write queue
  // ========================================================================

  // A write waits while the pipeline reads the same stream, because the
  // two-port macros leave a read of the address being written undefined.
  // The stream then stays busy in the pipeline for two cycles, so a write
  // waits for one cycle at most and two entries are enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_level <= '0;
    end else begin
      queue_level <= queue_level + 2'(push) - 2'(write);
    end
  end

  always_ff @(posedge clk) begin
    if (write) queue_entry[0] <= queue_entry[1];
    if (push) begin
      if (queue_level == 2'd0 || (queue_level == 2'd1 && write)) queue_entry[0] <= update;
      else queue_entry[1] <= update;
    end
  end

  assign push        = decode_hit && (update.mask != '0);
  assign queue_valid = queue_level != '0;
  assign queue_head  = queue_entry[0];
  assign queue_ready = !(rd_en_i && (rd_stream_i == queue_head.stream));
  assign write       = queue_valid && queue_ready;

  // The first write of a stream stores every field, starting from the
  // register reset values
  always_comb begin
    if (written_q[queue_head.stream]) begin
      write_data = queue_head.data;
      write_mask = queue_head.mask;
    end else begin
      write_data = (RingCfgReset & ~queue_head.mask) | (queue_head.data & queue_head.mask);
      write_mask = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= '0;
      read_written_q <= 1'b0;
    end else begin
      if (write) written_q[queue_head.stream] <= 1'b1;
      if (rd_en_i) read_written_q <= written_q[rd_stream_i];
    end
  end

  assign write_o = write;
  assign busy_o = queue_valid;

  assign seq_valid_o = decode_hit && (decode_offset == StrNextSeq);
  assign seq_stream_o = decode_stream;
  assign seq_value_o = cfg_wr_i.data;

  // ========================================================================
  // Storage
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(CfgW),
      .DEPTH(Streams)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(queue_head.stream),
      .wr_mask(write_mask),
      .wr_data(write_data),
      .rd_en  (rd_en_i),
      .rd_addr(rd_stream_i),
      .rd_data(ram_data)
  );

  assign ring_o = read_written_q ? ram_data : RingCfgReset;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (queue_level < 2'd2) || write)
  else $error("jsn_bufmgr_cfg: configuration write lost, queue full");

  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 2'd2)
  else $error("jsn_bufmgr_cfg: queue level %0d", queue_level);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
