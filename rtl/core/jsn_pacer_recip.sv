// ==========================================================================
// jsn_pacer_recip.sv : shared shift-and-subtract reciprocal of stream rates
// ==========================================================================

module jsn_pacer_recip
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               rate_wr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // high bits are zero below 128 streams
    input  logic [StreamW-1:0] rate_wr_stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  RateW-1:0] rate_wr_value_i,
    output logic               recip_valid_o,
    input  logic               recip_ready_i,
    output logic [StreamW-1:0] recip_stream_o,
    output logic [ RecipW-1:0] recip_o,
    output logic               recip_zero_o,
    output logic               busy_o
);

  localparam int unsigned NumStreams = Cfg.num_streams;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  // Quotient of 2^48 / rate has 49 bits, one per step
  localparam int unsigned QuotientW = 2 * FracW + 1;
  localparam int unsigned StepW = $clog2(QuotientW + 1);

  typedef enum logic [1:0] {
    DivIdle,
    DivLoad,
    DivRun,
    DivDone
  } div_state_e;

  div_state_e                  state;
  logic       [NumStreams-1:0] pending;
  logic                        pick_valid;
  logic       [    IndexW-1:0] pick_index;
  logic                        pick_take;
  logic       [     RateW-1:0] rate_rd_data;
  logic       [     RateW-1:0] divisor;
  logic       [     RateW-1:0] remainder;
  logic       [       RateW:0] shifted;
  logic                        subtract;
  logic       [ QuotientW-1:0] quotient;
  logic       [     StepW-1:0] step;
  logic       [   StreamW-1:0] stream;

  // ========================================================================
  // Latest rate per stream
  // ========================================================================

  jsn_ram_1r1w #(
      .WIDTH(RateW),
      .DEPTH(NumStreams)
  ) u_rate_ram (
      .clk    (clk),
      .wr_en  (rate_wr_valid_i),
      .wr_addr(IndexW'(rate_wr_stream_i)),
      .wr_mask({RateW{1'b1}}),
      .wr_data(rate_wr_value_i),
      .rd_en  (pick_take),
      .rd_addr(pick_index),
      .rd_data(rate_rd_data)
  );

  // A write during the read of the same stream re-arms it, so the newest
  // value is always divided last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= (pending & ~(pick_take ? (NumStreams'(1) << pick_index) : '0))
               | (rate_wr_valid_i ? (NumStreams'(1) << IndexW'(rate_wr_stream_i)) : '0);
    end
  end

  jsn_pacer_rr #(
      .WIDTH(NumStreams)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(pending),
      .take_i   (pick_take),
      .valid_o  (pick_valid),
      .index_o  (pick_index)
  );

  assign pick_take = (state == DivIdle) && pick_valid;

  // ========================================================================
  // Restoring division of 2^48 by the rate
  // ========================================================================

  assign shifted   = {remainder, (step == StepW'(QuotientW))};
  assign subtract  = (shifted >= {1'b0, divisor});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= DivIdle;
      stream    <= '0;
      divisor   <= '0;
      remainder <= '0;
      quotient  <= '0;
      step      <= '0;
    end else begin
      unique case (state)
        DivIdle: begin
          if (pick_take) begin
            stream <= StreamW'(pick_index);
            state  <= DivLoad;
          end
        end

        DivLoad: begin
          divisor   <= rate_rd_data;
          remainder <= '0;
          quotient  <= '0;
          step      <= StepW'(QuotientW);
          state     <= (rate_rd_data == '0) ? DivDone : DivRun;
        end

        DivRun: begin
          remainder <= subtract ? RateW'(shifted - {1'b0, divisor}) : RateW'(shifted);
          quotient  <= {quotient[QuotientW-2:0], subtract};
          step      <= step - 1'b1;
          if (step == StepW'(1)) state <= DivDone;
        end

        DivDone: begin
          if (recip_ready_i) state <= DivIdle;
        end

        default: state <= DivIdle;
      endcase
    end
  end

  // ========================================================================
  // Result
  // ========================================================================

  // A rate of 2^-24 gives exactly 2^48, which saturates one LSB low
  assign recip_valid_o  = (state == DivDone);
  assign recip_stream_o = stream;
  assign recip_zero_o   = (divisor == '0);
  assign recip_o        = quotient[QuotientW-1] ? {RecipW{1'b1}} : quotient[RecipW-1:0];

  assign busy_o         = (state != DivIdle) || (|pending);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recip_valid_o && !recip_ready_i |=> recip_valid_o && $stable(
      recip_o
  ) && $stable(
      recip_stream_o
  ))
  else $error("jsn_pacer_recip: result changed before it was taken");

  a_ram_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> busy_o)
  else $error("jsn_pacer_recip: rate RAM read while idle");

  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) (state == DivRun) |-> (remainder < divisor))
  else $error("jsn_pacer_recip: remainder not below divisor");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
