// ==========================================================================
// jsn_pacer_sched.sv : pacing table and ideal-time update pipeline
// ==========================================================================

module jsn_pacer_sched
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [IdealIntW-1:0] now_i,

    // Departure updates
    input  logic               desc_valid_i,
    output logic               desc_ready_o,
    input  logic [StreamW-1:0] desc_stream_i,
    input  logic [ FrameW-1:0] desc_frame_i,

    // Parity advances and requeues after a wait
    input  logic               event_valid_i,
    output logic               event_ready_o,
    input  logic [StreamW-1:0] event_stream_i,
    input  logic [ FrameW-1:0] event_frame_i,
    input  logic               event_requeue_i,

    // Parity length corrections
    input  logic                credit_valid_i,
    output logic                credit_ready_o,
    input  logic [ StreamW-1:0] credit_stream_i,
    input  logic                credit_slot_i,
    input  logic [CorrectW-1:0] credit_bytes_i,

    // Schedule starts
    input  logic       start_valid_i,
    output logic       start_ready_o,
    input  start_req_t start_i,

    // Reciprocals
    input  logic               recip_valid_i,
    output logic               recip_ready_o,
    input  logic [StreamW-1:0] recip_stream_i,
    input  logic [ RecipW-1:0] recip_i,
    input  logic               recip_zero_i,

    // Placement search
    output logic                     place_req_valid_o,
    output place_req_t               place_req_o,
    input  logic                     place_busy_i,
    input  logic                     place_done_valid_i,
    output logic                     place_done_ready_o,
    input  logic       [StreamW-1:0] place_done_stream_i,
    input  logic       [ IdealW-1:0] place_done_ideal_i,

    // New ideal times
    output logic                      sched_valid_o,
    output logic        [StreamW-1:0] sched_stream_o,
    output logic        [ IdealW-1:0] sched_ideal_o,
    output sched_kind_e               sched_kind_o,
    output logic                      sched_slot_o,

    output logic busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned TableW = IdealW + RecipW + CorrectW;
  localparam int unsigned RecipLsb = CorrectW;
  localparam int unsigned IdealLsb = RecipW + CorrectW;
  localparam int unsigned RefillFrame = Cfg.egress_buf_beats * BeatBytes / 2 + 98;
  localparam int unsigned RefillBuckets = 7;

  localparam logic [TableW-1:0] MaskIdeal = {{IdealW{1'b1}}, {RecipW{1'b0}}, {CorrectW{1'b0}}};
  localparam logic [TableW-1:0] MaskRecip = {{IdealW{1'b0}}, {RecipW{1'b1}}, {CorrectW{1'b0}}};
  localparam logic [TableW-1:0] MaskCorrect = {{IdealW{1'b0}}, {RecipW{1'b0}}, {CorrectW{1'b1}}};

  typedef enum logic [2:0] {
    OpDesc,
    OpStart,
    OpRecip,
    OpPlace,
    OpRequeue,
    OpCredit
  } op_e;

  typedef struct packed {
    logic               valid;
    op_e                op;
    logic [StreamW-1:0] stream;
    logic [FrameW-1:0]  frame;
    logic [PortW-1:0]   port;
    logic               fresh;
    logic               slot;
    logic [IdealW-1:0]  value;
  } op_t;

  op_t                         issue;
  op_t                         stage1;
  op_t                         stage2;
  op_t                         stage3;
  logic                        stall_desc;
  logic                        stall_event;
  logic                        stall_credit;
  logic                        stall_recip;
  logic                        stall_place;
  logic                        stall_start;
  logic                        start_in_flight;
  logic        [   TableW-1:0] table_rd_data;
  logic        [   IdealW-1:0] table_ideal;
  logic        [   RecipW-1:0] table_recip;
  logic        [ CorrectW-1:0] table_correct;
  logic        [ CorrectW-1:0] consume;
  logic                        credit_carry;
  logic        [ CorrectW-1:0] stage1_correct;
  logic        [   FrameW-1:0] stage1_frame;
  logic        [ CorrectW-1:0] stage2_correct;
  logic        [ CorrectW-1:0] stage3_correct;
  logic        [   IdealW-1:0] stage2_ideal;
  logic        [   RecipW-1:0] stage2_recip;
  logic        [ ProductW-1:0] product;
  logic        [   IdealW-1:0] stage3_ideal;
  logic        [ ProductW-1:0] stage3_product;
  logic        [   IdealW-1:0] next_ideal;
  logic signed [IdealIntW-1:0] ahead;
  logic                        keep;
  logic                        table_wr_en;
  logic        [   TableW-1:0] table_wr_mask;
  logic        [   TableW-1:0] table_wr_data;

  // ========================================================================
  // Issue
  // ========================================================================

  // An operation waits while another one on its stream is in flight, so the
  // table is never read before the previous write of the stream lands.
  function automatic logic busy_stream(input logic [StreamW-1:0] stream);
    return (stage1.valid && stage1.stream == stream) || (stage2.valid && stage2.stream == stream)
        || (stage3.valid && stage3.stream == stream);
  endfunction

  assign start_in_flight = (stage1.valid && stage1.op == OpStart)
                        || (stage2.valid && stage2.op == OpStart)
                        || (stage3.valid && stage3.op == OpStart);

  assign stall_desc = busy_stream(desc_stream_i);
  assign stall_event = busy_stream(event_stream_i);
  assign stall_credit = busy_stream(credit_stream_i);
  assign stall_recip = busy_stream(recip_stream_i);
  assign stall_place = busy_stream(place_done_stream_i);
  assign stall_start = busy_stream(start_i.stream) || start_in_flight || place_busy_i;

  always_comb begin
    issue              = '0;
    desc_ready_o       = 1'b0;
    event_ready_o      = 1'b0;
    credit_ready_o     = 1'b0;
    recip_ready_o      = 1'b0;
    place_done_ready_o = 1'b0;
    start_ready_o      = 1'b0;

    if (desc_valid_i && !stall_desc) begin
      desc_ready_o = 1'b1;
      issue.valid  = 1'b1;
      issue.op     = OpDesc;
      issue.stream = desc_stream_i;
      issue.frame  = desc_frame_i;
    end else if (event_valid_i && !stall_event) begin
      event_ready_o = 1'b1;
      issue.valid   = 1'b1;
      issue.op      = event_requeue_i ? OpRequeue : OpDesc;
      issue.stream  = event_stream_i;
      issue.frame   = event_frame_i;
    end else if (credit_valid_i && !stall_credit) begin
      credit_ready_o = 1'b1;
      issue.valid    = 1'b1;
      issue.op       = OpCredit;
      issue.stream   = credit_stream_i;
      issue.slot     = credit_slot_i;
      issue.value    = IdealW'(credit_bytes_i);
    end else if (recip_valid_i && !stall_recip) begin
      recip_ready_o = 1'b1;
      issue.valid   = 1'b1;
      issue.op      = OpRecip;
      issue.stream  = recip_stream_i;
      issue.value   = recip_zero_i ? '0 : IdealW'(recip_i);
    end else if (place_done_valid_i && !stall_place) begin
      place_done_ready_o = 1'b1;
      issue.valid        = 1'b1;
      issue.op           = OpPlace;
      issue.stream       = place_done_stream_i;
      issue.value        = place_done_ideal_i;
    end else if (start_valid_i && !stall_start) begin
      start_ready_o = 1'b1;
      issue.valid   = 1'b1;
      issue.op      = OpStart;
      issue.stream  = start_i.stream;
      issue.frame   = start_i.max_frame;
      issue.port    = start_i.port;
      issue.fresh   = start_i.fresh;
    end
  end

  // ========================================================================
  // Pacing table: ideal time, reciprocal and correction per stream
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(TableW),
      .DEPTH(NumStreams)
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(IndexW'(stage3.stream)),
      .wr_mask(table_wr_mask),
      .wr_data(table_wr_data),
      .rd_en  (issue.valid && issue.op != OpRecip && issue.op != OpPlace),
      .rd_addr(IndexW'(issue.stream)),
      .rd_data(table_rd_data)
  );

  assign table_ideal   = table_rd_data[TableW-1:IdealLsb];
  assign table_recip   = table_rd_data[IdealLsb-1:RecipLsb];
  assign table_correct = table_rd_data[CorrectW-1:0];

  // ========================================================================
  // Stage 1: correction taken from this update
  // ========================================================================

  // Bytes owed back by parity frames shorten later updates, but every update
  // still advances by at least MinAdvance bytes. A correction then never
  // moves a scheduled ideal time back, and it is used up within the frames
  // that follow because every frame is longer than MinAdvance.
  always_comb begin
    logic [CorrectW:0] sum;
    logic [FrameW-1:0] room;
    room = (stage1.frame > FrameW'(MinAdvance)) ? stage1.frame - FrameW'(MinAdvance) : '0;
    consume = (table_correct < CorrectW'(room)) ? table_correct : CorrectW'(room);
    sum = {1'b0, table_correct} + {1'b0, stage1.value[CorrectW-1:0]};
    credit_carry = sum[CorrectW];
    stage1_frame = stage1.frame;
    stage1_correct = table_correct;
    unique case (stage1.op)
      OpDesc: begin
        stage1_frame   = stage1.frame - FrameW'(consume);
        stage1_correct = table_correct - consume;
      end
      OpCredit: stage1_correct = sum[CorrectW] ? '1 : sum[CorrectW-1:0];
      default:  ;
    endcase
  end

  // ========================================================================
  // Stage 2: frame length times cycles per byte
  // ========================================================================

  // Operation fields and multiplier inputs load only with a valid operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1 <= '0;
      stage2 <= '0;
      stage3 <= '0;
    end else begin
      stage1.valid <= issue.valid;
      stage2.valid <= stage1.valid;
      stage3.valid <= stage2.valid;
      if (issue.valid) stage1 <= issue;
      if (stage1.valid) begin
        stage2       <= stage1;
        stage2.frame <= stage1_frame;
      end
      if (stage2.valid) stage3 <= stage2;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1.valid) begin
      stage2_ideal   <= table_ideal;
      stage2_recip   <= table_recip;
      stage2_correct <= stage1_correct;
    end
    if (stage2.valid) begin
      stage3_ideal   <= stage2_ideal;
      stage3_product <= product;
      stage3_correct <= stage2_correct;
    end
  end

  assign product    = ProductW'(stage2.frame) * ProductW'(stage2_recip);

  // ========================================================================
  // Stage 3: next ideal time, late check and table write
  // ========================================================================

  assign next_ideal = stage3_ideal + IdealW'(stage3_product);
  assign ahead      = stage3_ideal[IdealW-1:FracW] - now_i;
  assign keep       = stage3.fresh && !ahead[IdealIntW-1];

  always_comb begin
    table_wr_en   = 1'b0;
    table_wr_mask = '0;
    table_wr_data = '0;
    if (stage3.valid) begin
      unique case (stage3.op)
        OpDesc: begin
          table_wr_en   = 1'b1;
          table_wr_mask = MaskIdeal | MaskCorrect;
          table_wr_data = {next_ideal, {RecipW{1'b0}}, stage3_correct};
        end
        OpPlace: begin
          table_wr_en   = 1'b1;
          table_wr_mask = MaskIdeal | MaskCorrect;
          table_wr_data = {stage3.value, {RecipW{1'b0}}, {CorrectW{1'b0}}};
        end
        OpRecip: begin
          table_wr_en   = 1'b1;
          table_wr_mask = MaskRecip;
          table_wr_data = {{IdealW{1'b0}}, stage3.value[RecipW-1:0], {CorrectW{1'b0}}};
        end
        OpCredit: begin
          table_wr_en   = 1'b1;
          table_wr_mask = MaskCorrect;
          table_wr_data = {{IdealW{1'b0}}, {RecipW{1'b0}}, stage3_correct};
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    sched_valid_o  = 1'b0;
    sched_stream_o = stage3.stream;
    sched_ideal_o  = next_ideal;
    sched_kind_o   = SchedDesc;
    sched_slot_o   = stage3.slot;
    if (stage3.valid) begin
      unique case (stage3.op)
        OpDesc: begin
          sched_valid_o = 1'b1;
        end
        OpPlace: begin
          sched_valid_o = 1'b1;
          sched_ideal_o = stage3.value;
          sched_kind_o  = SchedPlace;
        end
        OpStart: begin
          sched_valid_o = keep;
          sched_ideal_o = stage3_ideal;
          sched_kind_o  = SchedKeep;
        end
        OpRequeue: begin
          sched_valid_o = 1'b1;
          sched_ideal_o = stage3_ideal;
          sched_kind_o  = SchedRequeue;
        end
        OpCredit: begin
          sched_valid_o = 1'b1;
          sched_ideal_o = stage3_ideal;
          sched_kind_o  = SchedCredit;
        end
        default: ;
      endcase
    end
  end

  // ========================================================================
  // Placement request for a late start
  // ========================================================================

  // Frame time in buckets of 16 cycles, rounded to nearest at 32 bytes per
  // cycle. The read engine presents a data frame only once its whole payload
  // has returned, and a payload above half the data buffer can be read in
  // full only as the frame ahead leaves. Back to back, such frames start
  // about 80 cycles after the frame ahead ends, and RefillBuckets covers it.
  assign place_req_valid_o = stage3.valid && (stage3.op == OpStart) && !keep;

  always_comb begin
    logic [    ProductW-1:0] gap_buckets;
    logic [FrameBucketW-1:0] refill;
    gap_buckets = stage3_product >> (FracW + BucketShift);
    place_req_o.stream = stage3.stream;
    place_req_o.port = stage3.port;
    refill = (stage3.frame > FrameW'(RefillFrame)) ? FrameBucketW'(RefillBuckets) : '0;
    place_req_o.frame_buckets   = (stage3.frame < FrameW'(768)) ? FrameBucketW'(1)
                                : FrameBucketW'((stage3.frame + FrameW'(256)) >> 9) + refill;
    place_req_o.gap_buckets     = (gap_buckets > ProductW'({SpanW{1'b1}})) ? {SpanW{1'b1}}
                                : SpanW'(gap_buckets);
  end

  assign busy_o = stage1.valid || stage2.valid || stage3.valid;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_ram_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   table_wr_en || issue.valid |-> busy_o || desc_valid_i || event_valid_i
                   || credit_valid_i || recip_valid_i || place_done_valid_i || start_valid_i)
  else $error("jsn_pacer_sched: pacing table enabled with no operation");

  a_one_placement :
  assert property (@(posedge clk) disable iff (!rst_n) place_req_valid_o |-> !place_busy_i)
  else $error("jsn_pacer_sched: placement requested while the search is busy");

  a_no_stream_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (stage1.valid && stage2.valid |-> stage1.stream != stage2.stream)
                   and (stage1.valid && stage3.valid |-> stage1.stream != stage3.stream)
                   and (stage2.valid && stage3.valid |-> stage2.stream != stage3.stream))
  else $error("jsn_pacer_sched: two operations of one stream in flight");

  a_correct_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage1.valid && stage1.op == OpCredit |-> !credit_carry)
  else $error("jsn_pacer_sched: correction of stream %0d saturates", stage1.stream);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
