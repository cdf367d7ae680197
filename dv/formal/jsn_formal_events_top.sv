// ==========================================================================
// jsn_formal_events_top.sv : event queue proof environment
// ==========================================================================

module jsn_formal_events_top
  import jsn_pkg::*;
  import jsn_formal_pkg::*;
(
    input logic                clk,
    input logic                event_valid,
    input event_t              event_in,
    input logic                unrec_valid,
    input event_t              unrec,
    input swq_status_t         swq_status [2],
    input count_pulse_t        count_in,
    input logic                access,
    input logic                write,
    input logic [ApbAddrW-1:0] addr,
    input logic [ApbDataW-1:0] wdata,
    input logic [        15:0] free_seq,
    input logic [        31:0] free_const
);
  localparam jsn_cfg_t Cfg = JsnCfgFormal;

  logic                rst_n;
  logic                init;
  logic                unrec_ready;
  logic [         1:0] swq_pop;
  logic [ApbDataW-1:0] rdata;
  logic                irq;

  jsn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init (init)
  );

  jsn_formal_free u_free (
      .clk      (clk),
      .init     (init),
      .seq_i    (free_seq),
      .const_i  (free_const),
      .any_seq  (),
      .any_const()
  );

  // The retransmit scheduler holds an unrecoverable event until taken
  jsn_formal_hold #($bits(event_t)) u_hold_unrec (
      clk, init, unrec_valid, unrec_ready, unrec);

  always_comb begin
    if (init) assume (!unrec_valid && !event_valid && !access);
  end

  jsn_regs_events #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid_i(event_valid),
      .event_i      (event_in),
      .unrec_valid_i(unrec_valid),
      .unrec_ready_o(unrec_ready),
      .unrec_i      (unrec),
      .swq_status_i (swq_status),
      .swq_pop_o    (swq_pop),
      .count_i      (count_in),
      .access_i     (access),
      .write_i      (write),
      .addr_i       (addr),
      .wdata_i      (wdata),
      .rdata_o      (rdata),
      .irq_o        (irq)
  );
endmodule
