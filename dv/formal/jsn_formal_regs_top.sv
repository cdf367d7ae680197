// ==========================================================================
// jsn_formal_regs_top.sv : register unit proof environment
// ==========================================================================

module jsn_formal_regs_top
  import jsn_pkg::*;
  import jsn_formal_pkg::*;
(
    input logic                clk,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic [         3:0] pstrb,
    input time_t               time_in,
    input logic                commit_ready,
    input logic                commit_refused,
    input logic                status_ready,
    input stream_state_t       status_rsp,
    input logic                event_valid,
    input event_t              event_in,
    input logic                unrec_valid,
    input event_t              unrec,
    input swq_status_t         swq_status [2],
    input logic [ApbDataW-1:0] swq_data [2],
    input count_pulse_t        count_in,
    input logic [3:0][RateW-1:0] path_rate,
    input logic [3:0][31:0]    path_srtt,
    input logic [StatW-1:0]    stat_data,
    input logic [NumGuardCounts-1:0][GuardCountW-1:0] guard_count,
    input logic [15:0]         free_seq,
    input logic [31:0]         free_const
);
  localparam jsn_cfg_t Cfg = JsnCfgFormal;
  localparam int unsigned HandshakeWait = 32;
  localparam int unsigned StatusDelay = 5;

  logic                     rst_n;
  logic                     init;
  logic                     pready;
  logic [ApbDataW-1:0]      prdata;
  logic                     pslverr;
  logic                     irq;
  logic                     cfg_wr_valid;
  cfg_write_t               cfg_wr;
  logic                     commit_valid;
  mode_commit_t             commit;
  logic                     status_valid;
  logic [StreamW-1:0]       status_stream;
  logic                     status_rsp_valid;
  logic                     unrec_ready;
  logic [1:0]               swq_read;
  logic [1:0]               swq_data_valid;
  logic [1:0]               swq_pop;
  logic [NumClockGates-1:0] clock_enable;
  logic                     stat_valid;
  stat_read_t               stat_read;
  logic                     stat_rsp_valid;
  logic [5:0]               commit_wait_q;
  logic [5:0]               status_wait_q;
  logic [StatusDelay-1:0]   status_taken_q;
  logic [1:0]               swq_read_q [2];
  logic [2:0]               stat_read_q;
  logic                     access_q;
  logic [ApbAddrW-1:0]      paddr_q;
  logic [ApbDataW-1:0]      pwdata_q;
  logic                     pwrite_q;
  logic [3:0]               pstrb_q;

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

  // ------------------------------------------------------------------------
  // APB master
  // ------------------------------------------------------------------------

  // Setup phase, then the access phase held with the same request until
  // PREADY
  always_ff @(posedge clk) begin
    access_q <= !init && psel && !(penable && pready);
    paddr_q  <= paddr;
    pwdata_q <= pwdata;
    pwrite_q <= pwrite;
    pstrb_q  <= pstrb;
  end

  always_comb begin
    if (init) begin
      assume (!psel);
    end else begin
      assume (!penable || psel);
      assume (access_q == (psel && penable));
      if (access_q) assume ((paddr == paddr_q) && (pwdata == pwdata_q) && (pwrite == pwrite_q) &&
                            (pstrb == pstrb_q));
    end
  end

  // ------------------------------------------------------------------------
  // Other units
  // ------------------------------------------------------------------------

  // The buffer manager raises its readies within 32 cycles and answers a
  // status read five cycles after its handshake. The software queues answer
  // two cycles after a window read and the statistics three cycles after a
  // low-word read.
  always_ff @(posedge clk) begin
    if (init) begin
      commit_wait_q  <= '0;
      status_wait_q  <= '0;
      status_taken_q <= '0;
      swq_read_q     <= '{default: '0};
      stat_read_q    <= '0;
    end else begin
      commit_wait_q  <= (commit_valid && !commit_ready) ? commit_wait_q + 1'b1 : '0;
      status_wait_q  <= (status_valid && !status_ready) ? status_wait_q + 1'b1 : '0;
      status_taken_q <= {status_taken_q[StatusDelay-2:0], status_valid && status_ready};
      swq_read_q[0]  <= {swq_read_q[0][0], swq_read[0]};
      swq_read_q[1]  <= {swq_read_q[1][0], swq_read[1]};
      stat_read_q    <= {stat_read_q[1:0], stat_valid};
    end
  end

  assign status_rsp_valid  = status_taken_q[StatusDelay-1];
  assign swq_data_valid[0] = swq_read_q[0][1];
  assign swq_data_valid[1] = swq_read_q[1][1];
  assign stat_rsp_valid    = stat_read_q[2];

  always_comb begin
    if (!init) begin
      assume (!commit_ready || commit_valid);
      assume (!status_ready || status_valid);
      assume (32'(commit_wait_q) < HandshakeWait - 1 || !commit_valid || commit_ready);
      assume (32'(status_wait_q) < HandshakeWait - 1 || !status_valid || status_ready);
    end
  end

  // ------------------------------------------------------------------------
  // Unit
  // ------------------------------------------------------------------------

  jsn_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (clk),
      .por_n                (rst_n),
      .rst_n                (rst_n),
      .engine_run_i         (rst_n),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (3'b000),
      .pready_o             (pready),
      .prdata_o             (prdata),
      .pslverr_o            (pslverr),
      .irq_o                (irq),
      .time_i               (time_in),
      .cfg_wr_valid_o       (cfg_wr_valid),
      .cfg_wr_o             (cfg_wr),
      .mode_commit_valid_o  (commit_valid),
      .mode_commit_ready_i  (commit_ready),
      .mode_commit_refused_i(commit_refused),
      .mode_commit_o        (commit),
      .status_req_valid_o   (status_valid),
      .status_req_ready_i   (status_ready),
      .status_req_stream_o  (status_stream),
      .status_rsp_valid_i   (status_rsp_valid),
      .status_rsp_i         (status_rsp),
      .event_valid_i        (event_valid),
      .event_i              (event_in),
      .stream_stopped_i     ('0),
      .unrec_valid_i        (unrec_valid),
      .unrec_ready_o        (unrec_ready),
      .unrec_i              (unrec),
      .swq_status_i         (swq_status),
      .swq_read_o           (swq_read),
      .swq_word_o           (),
      .swq_data_valid_i     (swq_data_valid),
      .swq_data_i           (swq_data),
      .swq_pop_o            (swq_pop),
      .count_i              (count_in),
      .path_rate_i          (path_rate),
      .path_srtt_i          (path_srtt),
      .clock_enable_o       (clock_enable),
      .stat_read_valid_o    (stat_valid),
      .stat_read_o          (stat_read),
      .stat_read_rsp_valid_i(stat_rsp_valid),
      .stat_read_data_i     (stat_data),
      .guard_count_i        (guard_count)
  );
endmodule
