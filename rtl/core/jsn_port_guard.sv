// ==========================================================================
// jsn_port_guard.sv : completes port protocols across engine reset
// ==========================================================================

module jsn_port_guard
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgDefault
) (
    input  logic                              clk,
    input  logic                              por_n,
    input  logic                              rst_n,
    output logic                              engine_rst_n_o,
    output logic                              engine_run_o,
    output logic                              por_sync_n_o,
    input  logic                              e_aw_valid_i,
    output logic                              e_aw_ready_o,
    input  axi_addr_t                         e_aw_i,
    output logic                              m_aw_valid_o,
    input  logic                              m_aw_ready_i,
    output axi_addr_t                         m_aw_o,
    input  logic                              e_w_valid_i,
    output logic                              e_w_ready_o,
    input  axi_wdata_t                        e_w_i,
    output logic                              m_w_valid_o,
    input  logic                              m_w_ready_i,
    output axi_wdata_t                        m_w_o,
    input  logic                              m_b_valid_i,
    output logic                              m_b_ready_o,
    input  axi_bresp_t                        m_b_i,
    output logic                              e_b_valid_o,
    input  logic                              e_b_ready_i,
    output axi_bresp_t                        e_b_o,
    input  logic                              e_ar_valid_i,
    output logic                              e_ar_ready_o,
    input  axi_addr_t                         e_ar_i,
    output logic                              m_ar_valid_o,
    input  logic                              m_ar_ready_i,
    output axi_addr_t                         m_ar_o,
    input  logic                              m_r_valid_i,
    output logic                              m_r_ready_o,
    input  axi_rdata_t                        m_r_i,
    output logic                              e_r_valid_o,
    input  logic                              e_r_ready_i,
    output axi_rdata_t                        e_r_o,
    input  logic       [1:0]                  e_tvalid_i,
    output logic       [1:0]                  e_tready_o,
    input  logic       [1:0][EgressDataW-1:0] e_tdata_i,
    input  logic       [1:0][EgressKeepW-1:0] e_tkeep_i,
    input  logic       [1:0]                  e_tlast_i,
    input  logic       [1:0]                  e_tuser_i,
    output logic       [1:0]                  m_tvalid_o,
    input  logic       [1:0]                  m_tready_i,
    output logic       [1:0][EgressDataW-1:0] m_tdata_o,
    output logic       [1:0][EgressKeepW-1:0] m_tkeep_o,
    output logic       [1:0]                  m_tlast_o,
    output logic       [1:0]                  m_tuser_o,
    input  logic                              s_ingest_tvalid_i,
    output logic                              s_ingest_tready_o,
    input  logic                              s_ingest_tlast_i,
    output logic                              e_ingest_tvalid_o,
    input  logic                              e_ingest_tready_i,
    input  logic       [1:0]                  s_report_tvalid_i,
    output logic       [1:0]                  s_report_tready_o,
    input  logic       [1:0]                  s_report_tlast_i,
    output logic       [1:0]                  e_report_tvalid_o,
    input  logic       [1:0]                  e_report_tready_i,
    output logic       [NumGuardCounts-1:0][GuardCountW-1:0] count_o
);

  // ========================================================================
  // Sizes
  // ========================================================================

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumIds = 1 << AxiIdW;
  localparam int unsigned BeatW = $clog2(MaxBurstBeats);

  // The ingest unit has at most five bursts on AW whose W beats are not all
  // sent, and at most 160 bursts without a write response
  localparam int unsigned OpenBursts = 8;
  localparam int unsigned OpenIdxW = $clog2(OpenBursts);
  localparam int unsigned OpenCountW = OpenIdxW + 1;
  localparam int unsigned WriteCountW = 8;

  // Ingest port first, then the report ports
  localparam int unsigned NumIngress = 1 + NumPorts;

  // ========================================================================
  // Resets
  // ========================================================================

  logic guard_rst_n;
  logic release_n;
  logic engine_d;
  logic engine_q;
  logic select_q;
  logic in_reset;
  logic drained;

  jsn_reset_sync u_guard_sync (
      .clk      (clk),
      .init_n   (1'b1),
      .rst_n    (por_n),
      .test_en_i(1'b0),
      .rst_n_o  (guard_rst_n)
  );

  // rst_n is sampled for both edges, so the engine reset and the pins
  // switch at a clock edge
  jsn_reset_sync #(
      .SyncAssert(1'b1)
  ) u_engine_sync (
      .clk      (clk),
      .init_n   (por_n),
      .rst_n    (rst_n),
      .test_en_i(1'b0),
      .rst_n_o  (release_n)
  );

  // Asserted one edge after the synchronizer, released one edge after it
  // once nothing is owed at the pins
  assign engine_d = release_n && (engine_q || drained);

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      engine_q <= 1'b0;
    end else begin
      engine_q <= engine_d;
    end
  end

  // The select and the APB refusal take a copy of engine_q. The engine
  // reset net is taken out of timing in make synth, and the copy keeps
  // these data paths timed. Its own output closes the loop, so synthesis
  // does not merge the two flops.
  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      select_q <= 1'b0;
    end else begin
      select_q <= release_n && (select_q || drained);
    end
  end

  assign engine_rst_n_o = engine_q;
  assign engine_run_o   = select_q;
  assign por_sync_n_o   = guard_rst_n;
  assign in_reset       = !select_q;

  // ========================================================================
  // Write address
  // ========================================================================

  logic      aw_pending_q;
  axi_addr_t aw_q;
  logic      aw_take;
  logic      aw_commit;

  assign m_aw_valid_o = in_reset ? aw_pending_q : e_aw_valid_i;
  assign m_aw_o       = in_reset ? aw_q : e_aw_i;
  assign e_aw_ready_o = !in_reset && m_aw_ready_i;
  assign aw_take      = m_aw_valid_o && m_aw_ready_i;

  // A request counts from its first valid cycle, because W beats may be
  // sent before AWREADY
  assign aw_commit    = !in_reset && e_aw_valid_i && !aw_pending_q;

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      aw_pending_q <= 1'b0;
    end else begin
      aw_pending_q <= m_aw_valid_o && !m_aw_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_commit) aw_q <= e_aw_i;
  end

  // ========================================================================
  // Write data
  // ========================================================================

  logic [     BeatW-1:0] burst_len_q  [OpenBursts];
  logic [  OpenIdxW-1:0] burst_head_q;
  logic [  OpenIdxW-1:0] burst_tail_q;
  logic [OpenCountW-1:0] open_count_q;
  logic [     BeatW-1:0] w_beat_q;
  logic [     BeatW-1:0] head_len;
  logic                  w_last;
  logic                  w_open;
  logic                  w_take;
  logic                  w_done;
  logic                  w_stall_q;
  axi_wdata_t            w_hold_q;

  // A burst presented in this cycle is the head when none is open
  assign head_len = (open_count_q == '0) ? BeatW'(e_aw_i.len) : burst_len_q[burst_head_q];
  assign w_last = w_beat_q == head_len;

  // An engine beat waits until its burst is open, because the skid buffer
  // in front of AW can hold the request back behind earlier ones
  assign w_open = (open_count_q != '0) || aw_commit;

  assign m_w_valid_o = in_reset ? (open_count_q != '0) : (e_w_valid_i && w_open);
  assign e_w_ready_o = !in_reset && m_w_ready_i && w_open;
  assign w_take = m_w_valid_o && m_w_ready_i;
  assign w_done = w_take && w_last;

  // A beat held at the reset goes first, then the zero-strobe beats
  always_comb begin
    if (!in_reset) begin
      m_w_o = e_w_i;
    end else if (w_stall_q) begin
      m_w_o = w_hold_q;
    end else begin
      m_w_o      = '0;
      m_w_o.last = w_last;
    end
  end

  // An engine beat that waits at an edge must appear unchanged in the next
  // cycle, also when the engine reset falls in between. The copy loads with
  // every beat presented while none waits, so WREADY stays off its enable.
  always_ff @(posedge clk) begin
    if (!in_reset && m_w_valid_o && !w_stall_q) w_hold_q <= e_w_i;
  end

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      burst_head_q <= '0;
      burst_tail_q <= '0;
      open_count_q <= '0;
      w_beat_q     <= '0;
      w_stall_q    <= 1'b0;
    end else begin
      w_stall_q    <= (in_reset ? w_stall_q : m_w_valid_o) && !m_w_ready_i;
      if (aw_commit) burst_tail_q <= burst_tail_q + 1'b1;
      if (w_done) burst_head_q <= burst_head_q + 1'b1;
      open_count_q <= open_count_q + OpenCountW'(aw_commit) - OpenCountW'(w_done);
      if (w_take) w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_commit) burst_len_q[burst_tail_q] <= BeatW'(e_aw_i.len);
  end

  // ========================================================================
  // Write response
  // ========================================================================

  logic [WriteCountW-1:0] write_count_q;
  logic                   b_take;

  assign m_b_ready_o = in_reset ? (write_count_q != '0) : e_b_ready_i;
  assign e_b_valid_o = !in_reset && m_b_valid_i;
  assign e_b_o       = m_b_i;
  assign b_take      = m_b_valid_i && m_b_ready_o && (write_count_q != '0);

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      write_count_q <= '0;
    end else begin
      write_count_q <= write_count_q + WriteCountW'(aw_take) - WriteCountW'(b_take);
    end
  end

  // ========================================================================
  // Read address and read data
  // ========================================================================

  logic                   ar_pending_q;
  axi_addr_t              ar_q;
  logic                   ar_take;
  logic                   r_done;
  logic      [NumIds-1:0] read_busy_q;

  assign m_ar_valid_o = in_reset ? ar_pending_q : e_ar_valid_i;
  assign m_ar_o       = in_reset ? ar_q : e_ar_i;
  assign e_ar_ready_o = !in_reset && m_ar_ready_i;
  assign ar_take      = m_ar_valid_o && m_ar_ready_i;

  assign m_r_ready_o  = in_reset ? (read_busy_q != '0) : e_r_ready_i;
  assign e_r_valid_o  = !in_reset && m_r_valid_i;
  assign e_r_o        = m_r_i;
  assign r_done       = m_r_valid_i && m_r_ready_o && m_r_i.last;

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      ar_pending_q <= 1'b0;
      read_busy_q  <= '0;
    end else begin
      ar_pending_q <= m_ar_valid_o && !m_ar_ready_i;
      if (r_done) read_busy_q[m_r_i.id] <= 1'b0;
      if (ar_take) read_busy_q[m_ar_o.id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!in_reset && e_ar_valid_i && !ar_pending_q) ar_q <= e_ar_i;
  end

  // ========================================================================
  // Egress ports
  // ========================================================================

  logic [NumPorts-1:0]                  egress_open_q;
  logic [NumPorts-1:0]                  egress_stall_q;
  logic [NumPorts-1:0]                  egress_owed;
  logic [NumPorts-1:0]                  egress_take;
  logic [NumPorts-1:0][EgressDataW-1:0] hold_tdata_q;
  logic [NumPorts-1:0][EgressKeepW-1:0] hold_tkeep_q;
  logic [NumPorts-1:0]                  hold_tlast_q;
  logic [NumPorts-1:0]                  hold_tuser_q;

  assign egress_owed = egress_open_q | egress_stall_q;

  // A beat held at the reset goes first. The abort beat then ends the frame
  // if the held beat left it open.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      if (!in_reset) begin
        m_tvalid_o[port] = e_tvalid_i[port];
        m_tdata_o[port]  = e_tdata_i[port];
        m_tkeep_o[port]  = e_tkeep_i[port];
        m_tlast_o[port]  = e_tlast_i[port];
        m_tuser_o[port]  = e_tuser_i[port];
      end else if (egress_stall_q[port]) begin
        m_tvalid_o[port] = 1'b1;
        m_tdata_o[port]  = hold_tdata_q[port];
        m_tkeep_o[port]  = hold_tkeep_q[port];
        m_tlast_o[port]  = hold_tlast_q[port];
        m_tuser_o[port]  = hold_tuser_q[port];
      end else begin
        m_tvalid_o[port] = egress_open_q[port];
        m_tdata_o[port]  = '0;
        m_tkeep_o[port]  = EgressKeepW'(1);
        m_tlast_o[port]  = 1'b1;
        m_tuser_o[port]  = 1'b1;
      end
    end
  end

  assign e_tready_o  = in_reset ? '0 : m_tready_i;
  assign egress_take = m_tvalid_o & m_tready_i;

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      egress_open_q  <= '0;
      egress_stall_q <= '0;
    end else begin
      egress_open_q  <= (egress_open_q & ~egress_take) | (egress_take & ~m_tlast_o);
      egress_stall_q <= (in_reset ? egress_stall_q : e_tvalid_i) & ~m_tready_i;
    end
  end

  // Loaded as the W copy is
  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (!in_reset && e_tvalid_i[port] && !egress_stall_q[port]) begin
        hold_tdata_q[port] <= e_tdata_i[port];
        hold_tkeep_q[port] <= e_tkeep_i[port];
        hold_tlast_q[port] <= e_tlast_i[port];
        hold_tuser_q[port] <= e_tuser_i[port];
      end
    end
  end

  // ========================================================================
  // Ingest and report ingress
  // ========================================================================

  logic [NumIngress-1:0] in_valid;
  logic [NumIngress-1:0] in_last;
  logic [NumIngress-1:0] in_engine_ready;
  logic [NumIngress-1:0] in_ready;
  logic [NumIngress-1:0] in_engine_valid;
  logic [NumIngress-1:0] in_take;
  logic [NumIngress-1:0] in_reset_all;
  logic [NumIngress-1:0] in_open_q;
  logic [NumIngress-1:0] in_drop_q;
  logic [NumIngress-1:0] in_drop;

  assign in_valid          = {s_report_tvalid_i, s_ingest_tvalid_i};
  assign in_last           = {s_report_tlast_i, s_ingest_tlast_i};
  assign in_engine_ready   = {e_report_tready_i, e_ingest_tready_i};
  assign in_reset_all      = {NumIngress{in_reset}};

  // A transfer open at reset is taken and discarded up to its TLAST, also
  // after the engine is released
  assign in_drop           = in_drop_q | (in_reset_all & in_open_q);
  assign in_ready          = in_drop | (~in_reset_all & in_engine_ready);
  assign in_engine_valid   = in_valid & ~in_drop & ~in_reset_all;
  assign in_take           = in_valid & in_ready;

  assign s_ingest_tready_o = in_ready[0];
  assign s_report_tready_o = in_ready[NumIngress-1:1];
  assign e_ingest_tvalid_o = in_engine_valid[0];
  assign e_report_tvalid_o = in_engine_valid[NumIngress-1:1];

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      in_open_q <= '0;
      in_drop_q <= '0;
    end else begin
      in_open_q <= (in_open_q & ~in_take) | (in_take & ~in_last);
      in_drop_q <= in_drop & ~(in_take & in_last);
    end
  end

  // ========================================================================
  // Counters
  // ========================================================================

  logic                                       engine_seen_q;
  logic [NumGuardCounts-1:0]                  count_event;
  logic [NumGuardCounts-1:0][GuardCountW-1:0] count_q;

  always_comb begin
    count_event                  = '0;
    count_event[GuardResets]     = engine_seen_q && in_reset;
    count_event[GuardAwHeld]     = in_reset && aw_take;
    count_event[GuardArHeld]     = in_reset && ar_take;
    count_event[GuardWHeld]      = in_reset && w_stall_q && m_w_ready_i;
    count_event[GuardWZero]      = in_reset && !w_stall_q && w_take;
    count_event[GuardBDrained]   = in_reset && m_b_valid_i && m_b_ready_o;
    count_event[GuardRDrained]   = in_reset && m_r_valid_i && m_r_ready_o;
    count_event[GuardIngestDrop] = in_take[0] && in_drop[0];
    for (int port = 0; port < NumPorts; port++) begin
      count_event[int'(GuardEgressHeld0)+port] = in_reset && egress_stall_q[port] &&
          m_tready_i[port];
      count_event[int'(GuardAbort0)+port] = in_reset && !egress_stall_q[port] &&
          egress_take[port];
      count_event[int'(GuardReportDrop0)+port] = in_take[1+port] && in_drop[1+port];
    end
  end

  always_ff @(posedge clk or negedge guard_rst_n) begin
    if (!guard_rst_n) begin
      engine_seen_q <= 1'b0;
      count_q       <= '0;
    end else begin
      engine_seen_q <= select_q;
      for (int index = 0; index < NumGuardCounts; index++) begin
        if (count_event[index]) count_q[index] <= count_q[index] + 1'b1;
      end
    end
  end

  assign count_o = count_q;

  // ========================================================================
  // Drain
  // ========================================================================

  assign drained = !aw_pending_q && !ar_pending_q && !w_stall_q && (open_count_q == '0) &&
      (write_count_q == '0) && (read_busy_q == '0) && (egress_owed == '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NumPorts == 2 && Cfg.num_read_ids <= NumIds)
    else $fatal(1, "jsn_port_guard: two ports and at most %0d read IDs", NumIds);
  end

  /* verilator lint_off SYNCASYNCNET */  // the properties sample the resets

  // Engine side
  a_aw_before_w :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && m_w_valid_o |-> (open_count_q != '0) || aw_commit)
  else $error("jsn_port_guard: W beat before its AW");

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && m_w_valid_o |-> e_w_i.last == w_last)
  else $error("jsn_port_guard: WLAST does not end the burst of the AW");

  a_aw_len :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && e_aw_valid_i |-> e_aw_i.len < AxiLenW'(MaxBurstBeats))
  else $error("jsn_port_guard: burst of more than %0d beats", MaxBurstBeats);

  a_engine_aw_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && e_aw_valid_i && !m_aw_ready_i |=>
                   in_reset || (e_aw_valid_i && $stable(
      e_aw_i
  )))
  else $error("jsn_port_guard: engine changed AW before AWREADY");

  a_engine_ar_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && e_ar_valid_i && !m_ar_ready_i |=>
                   in_reset || (e_ar_valid_i && $stable(
      e_ar_i
  )))
  else $error("jsn_port_guard: engine changed AR before ARREADY");

  a_engine_w_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   !in_reset && e_w_valid_i && !m_w_ready_i |=>
                   in_reset || (e_w_valid_i && $stable(
      e_w_i
  )))
  else $error("jsn_port_guard: engine changed W before WREADY");

  for (genvar port = 0; port < NumPorts; port++) begin : g_engine_egress_check
    a_engine_egress_stable :
    assert property (@(posedge clk) disable iff (!guard_rst_n)
                     !in_reset && e_tvalid_i[port] && !m_tready_i[port] |=>
                     in_reset || (e_tvalid_i[port] && $stable(
        e_tdata_i[port]
    ) && $stable(
        e_tkeep_i[port]
    ) && $stable(
        e_tlast_i[port]
    ) && $stable(
        e_tuser_i[port]
    )))
    else $error("jsn_port_guard: engine changed egress %0d beat before TREADY", port);
  end

  a_read_id_free :
  assert property (@(posedge clk) disable iff (!guard_rst_n) ar_take |-> !read_busy_q[m_ar_o.id])
  else $error("jsn_port_guard: read on ID %0d with a burst outstanding", m_ar_o.id);

  // Counters
  a_open_overflow :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   aw_commit |-> (open_count_q < OpenCountW'(OpenBursts)) || w_done)
  else $error("jsn_port_guard: more than %0d bursts with W beats due", OpenBursts);

  a_open_underflow :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   w_take |-> (open_count_q != '0) || aw_commit)
  else $error("jsn_port_guard: W beat with no burst open");

  a_write_overflow :
  assert property (@(posedge clk) disable iff (!guard_rst_n) aw_take |-> write_count_q != '1)
  else $error("jsn_port_guard: write response count overflowed");

  // A response with nothing outstanding is legal at the pins while the
  // engine runs (the engine counts it as stray), so only the guard's own
  // draining is checked
  a_write_underflow :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset && m_b_valid_i && m_b_ready_o |-> write_count_q != '0)
  else $error("jsn_port_guard: write response drained with no write outstanding");

  a_read_underflow :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset && m_r_valid_i && m_r_ready_o |-> read_busy_q[m_r_i.id])
  else $error("jsn_port_guard: read data drained on idle ID %0d", m_r_i.id);

  // Pins while the engine is in reset
  a_reset_pins :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset |->
                   (!m_aw_valid_o || aw_pending_q) && (!m_ar_valid_o || ar_pending_q) &&
                   (!m_w_valid_o || open_count_q != '0) &&
                   (!m_b_ready_o || write_count_q != '0) &&
                   (!m_r_ready_o || read_busy_q != '0) &&
                   ((m_tvalid_o & ~egress_owed) == '0) && ((in_ready & ~in_drop) == '0))
  else $error("jsn_port_guard: pin handshake in reset not owed by the guard");

  a_reset_engine_side :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset |->
                   !e_aw_ready_o && !e_w_ready_o && !e_ar_ready_o && !e_b_valid_o &&
                   !e_r_valid_o && (e_tready_o == '0) && (in_engine_valid == '0))
  else $error("jsn_port_guard: engine side active in reset");

  a_guard_aw_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset && m_aw_valid_o && !m_aw_ready_i |=>
                   m_aw_valid_o && $stable(
      m_aw_o
  ))
  else $error("jsn_port_guard: AW changed before AWREADY");

  a_guard_ar_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset && m_ar_valid_o && !m_ar_ready_i |=>
                   m_ar_valid_o && $stable(
      m_ar_o
  ))
  else $error("jsn_port_guard: AR changed before ARREADY");

  a_guard_w_stable :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   in_reset && m_w_valid_o && !m_w_ready_i |=>
                   m_w_valid_o && $stable(
      m_w_o
  ))
  else $error("jsn_port_guard: W changed before WREADY");

  for (genvar port = 0; port < NumPorts; port++) begin : g_egress_check
    a_guard_egress_stable :
    assert property (@(posedge clk) disable iff (!guard_rst_n)
                     in_reset && m_tvalid_o[port] && !m_tready_i[port] |=>
                     m_tvalid_o[port] && $stable(
        m_tdata_o[port]
    ) && $stable(
        m_tkeep_o[port]
    ) && $stable(
        m_tlast_o[port]
    ) && $stable(
        m_tuser_o[port]
    ))
    else $error("jsn_port_guard: egress %0d beat changed before TREADY", port);
  end

  // Release
  a_release_drained :
  assert property (@(posedge clk) disable iff (!guard_rst_n) !engine_q ##1 engine_q |-> $past(
      drained && release_n
  ))
  else $error("jsn_port_guard: engine released with a transfer owed");

  a_drained_on_release :
  assert property (@(posedge clk) disable iff (!guard_rst_n) !engine_q ##1 engine_q |-> drained)
  else $error("jsn_port_guard: transfer owed in the first cycle out of reset");

  // Select and engine reset change at clock edges only. The value that the
  // flops take at each edge must hold until just before the next edge, so
  // a change through an asynchronous path fails here.
  a_select_is_reset :
  assert property (@(posedge clk) disable iff (!guard_rst_n) select_q == engine_q)
  else $error("jsn_port_guard: select and engine reset differ");

  a_reset_at_edge :
  assert property (@(posedge clk) disable iff (!guard_rst_n)
                   engine_rst_n_o == $past(engine_d) && in_reset == !$past(engine_d))
  else $error("jsn_port_guard: select or engine reset changed between clock edges");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
