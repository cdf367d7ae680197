// ==========================================================================
// tb_port_guard.sv : unit testbench of the port guard
// ==========================================================================

module tb_port_guard;
  import jsn_pkg::*;

  localparam jsn_cfg_t Cfg = JsnCfgFull;
  localparam int NumPorts = 2;
  localparam int NumIds = 1 << AxiIdW;
  localparam int NumIngress = 3;
  localparam int MaxOpenWrites = 4;
  localparam int WaitLimit = 20000;
  localparam int Rounds = 24;
  localparam int WatchdogCycles = 3000000;

  // ========================================================================
  // Records
  // ========================================================================

  // A write burst, on the engine side and again in the memory controller
  class write_c;
    int unsigned serial;
    int unsigned epoch;
    int unsigned len;
    int unsigned beat;
    bit          shown;
  endclass

  class read_c;
    int unsigned id;
    int unsigned serial;
    int unsigned epoch;
    int unsigned len;
    int unsigned sent;
    longint      ready_cycle;
  endclass

  typedef struct {
    axi_wdata_t beat;
    bit         in_reset;
  } w_beat_t;

  typedef struct {
    int unsigned epoch;
    longint      ready_cycle;
  } b_entry_t;

  // ========================================================================
  // DUT
  // ========================================================================

  logic                                         clk;
  logic                                         por_n;
  logic                                         rst_n;
  logic                                         engine_rst_n;
  logic                                         engine_run;
  logic                                         por_sync_n;
  logic                                         e_aw_valid;
  logic                                         e_aw_ready;
  axi_addr_t                                    e_aw;
  logic                                         m_aw_valid;
  logic                                         m_aw_ready;
  axi_addr_t                                    m_aw;
  logic                                         e_w_valid;
  logic                                         e_w_ready;
  axi_wdata_t                                   e_w;
  logic                                         m_w_valid;
  logic                                         m_w_ready;
  axi_wdata_t                                   m_w;
  logic                                         m_b_valid;
  logic                                         m_b_ready;
  axi_bresp_t                                   m_b;
  logic                                         e_b_valid;
  logic                                         e_b_ready;
  axi_bresp_t                                   e_b;
  logic                                         e_ar_valid;
  logic                                         e_ar_ready;
  axi_addr_t                                    e_ar;
  logic                                         m_ar_valid;
  logic                                         m_ar_ready;
  axi_addr_t                                    m_ar;
  logic                                         m_r_valid;
  logic                                         m_r_ready;
  axi_rdata_t                                   m_r;
  logic                                         e_r_valid;
  logic                                         e_r_ready;
  axi_rdata_t                                   e_r;
  logic       [  NumPorts-1:0]                  e_tvalid;
  logic       [  NumPorts-1:0]                  e_tready;
  logic       [  NumPorts-1:0][EgressDataW-1:0] e_tdata;
  logic       [  NumPorts-1:0][EgressKeepW-1:0] e_tkeep;
  logic       [  NumPorts-1:0]                  e_tlast;
  logic       [  NumPorts-1:0]                  e_tuser;
  logic       [  NumPorts-1:0]                  m_tvalid;
  logic       [  NumPorts-1:0]                  m_tready;
  logic       [  NumPorts-1:0][EgressDataW-1:0] m_tdata;
  logic       [  NumPorts-1:0][EgressKeepW-1:0] m_tkeep;
  logic       [  NumPorts-1:0]                  m_tlast;
  logic       [  NumPorts-1:0]                  m_tuser;
  logic       [NumIngress-1:0]                  s_in_valid;
  logic       [NumIngress-1:0]                  s_in_ready;
  logic       [NumIngress-1:0]                  s_in_last;
  logic       [NumIngress-1:0][           63:0] s_in_tag;
  logic       [NumIngress-1:0]                  e_in_valid;
  logic       [NumIngress-1:0]                  e_in_ready;
  logic       [NumIngress-1:0]                  e_in_ready_q;
  logic                                         e_r_ready_q;
  logic       [NumGuardCounts-1:0][GuardCountW-1:0] guard_count;

  jsn_port_guard #(
      .Cfg(Cfg)
  ) dut (
      .clk              (clk),
      .por_n            (por_n),
      .rst_n            (rst_n),
      .engine_rst_n_o   (engine_rst_n),
      .engine_run_o     (engine_run),
      .por_sync_n_o     (por_sync_n),
      .e_aw_valid_i     (e_aw_valid),
      .e_aw_ready_o     (e_aw_ready),
      .e_aw_i           (e_aw),
      .m_aw_valid_o     (m_aw_valid),
      .m_aw_ready_i     (m_aw_ready),
      .m_aw_o           (m_aw),
      .e_w_valid_i      (e_w_valid),
      .e_w_ready_o      (e_w_ready),
      .e_w_i            (e_w),
      .m_w_valid_o      (m_w_valid),
      .m_w_ready_i      (m_w_ready),
      .m_w_o            (m_w),
      .m_b_valid_i      (m_b_valid),
      .m_b_ready_o      (m_b_ready),
      .m_b_i            (m_b),
      .e_b_valid_o      (e_b_valid),
      .e_b_ready_i      (e_b_ready),
      .e_b_o            (e_b),
      .e_ar_valid_i     (e_ar_valid),
      .e_ar_ready_o     (e_ar_ready),
      .e_ar_i           (e_ar),
      .m_ar_valid_o     (m_ar_valid),
      .m_ar_ready_i     (m_ar_ready),
      .m_ar_o           (m_ar),
      .m_r_valid_i      (m_r_valid),
      .m_r_ready_o      (m_r_ready),
      .m_r_i            (m_r),
      .e_r_valid_o      (e_r_valid),
      .e_r_ready_i      (e_r_ready),
      .e_r_o            (e_r),
      .e_tvalid_i       (e_tvalid),
      .e_tready_o       (e_tready),
      .e_tdata_i        (e_tdata),
      .e_tkeep_i        (e_tkeep),
      .e_tlast_i        (e_tlast),
      .e_tuser_i        (e_tuser),
      .m_tvalid_o       (m_tvalid),
      .m_tready_i       (m_tready),
      .m_tdata_o        (m_tdata),
      .m_tkeep_o        (m_tkeep),
      .m_tlast_o        (m_tlast),
      .m_tuser_o        (m_tuser),
      .s_ingest_tvalid_i(s_in_valid[0]),
      .s_ingest_tready_o(s_in_ready[0]),
      .s_ingest_tlast_i (s_in_last[0]),
      .e_ingest_tvalid_o(e_in_valid[0]),
      .e_ingest_tready_i(e_in_ready[0]),
      .s_report_tvalid_i(s_in_valid[2:1]),
      .s_report_tready_o(s_in_ready[2:1]),
      .s_report_tlast_i (s_in_last[2:1]),
      .e_report_tvalid_o(e_in_valid[2:1]),
      .e_report_tready_i(e_in_ready[2:1]),
      .count_o          (guard_count)
  );

  // The engine's ready outputs follow its reset, as in the engine units
  assign e_b_ready  = engine_rst_n;
  assign e_r_ready  = engine_rst_n && e_r_ready_q;
  assign e_in_ready = {NumIngress{engine_rst_n}} & e_in_ready_q;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ========================================================================
  // Knobs, counts and helpers
  // ========================================================================

  int          aw_ready_pct;
  int          w_ready_pct;
  int          ar_ready_pct;
  int          r_valid_pct;
  int          mac_ready_pct;
  int          src_valid_pct;
  int          src_start_pct;
  int          engine_ready_pct;
  int          write_pct;
  int          read_pct;
  int          frame_pct;
  int          read_latency_max;
  bit          hold_aw_ready;
  bit          freeze;
  bit          hold_ar_ready;
  bit          sources_stop;
  bit          eager;
  bit          first_check;

  longint      cycle;
  int unsigned epoch;
  int          errors;
  int          errors_at_start;
  string       first_error;
  int          tests_passed;
  int          tests_failed;

  // Coverage of the cases each test aims at
  int          resets;
  int          resets_mid_write;
  int          resets_reads_out;
  int          resets_egress_open;
  int          resets_ingress_open;
  int          guard_aw_accepted;
  int          guard_ar_accepted;
  int          guard_w_beats;
  int          guard_b_taken;
  int          guard_r_taken;
  int          abort_beats;
  int          frames_ended;
  int          frames_owed;
  int          drops_done;
  int          drops_after_release;
  int          whole_transfers;
  int          w_held;
  int          w_held_last;
  int          egress_held;
  int          egress_held_last;
  int          egress_held_tuser;
  int          ids_reused;
  int          first_cycle_hits;

  // Expected guard counters, from the pins since the last power-on reset
  int unsigned model_count     [NumGuardCounts];
  int          count_checks;

  function automatic void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors - errors_at_start <= 20) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ========================================================================
  // Encodings
  // ========================================================================

  // Address: epoch in bits 39:32, serial in 31:6
  function automatic axi_addr_t make_addr(int unsigned id, int unsigned at_epoch,
                                          int unsigned serial, int unsigned len);
    axi_addr_t request;
    request.id   = AxiIdW'(id);
    request.addr = {8'(at_epoch), 26'(serial), 6'd0};
    request.len  = AxiLenW'(len);
    return request;
  endfunction

  function automatic logic [AxiDataW-1:0] write_data(int unsigned serial, int unsigned beat);
    return AxiDataW'({8'hA5, 8'(beat), 32'(serial)});
  endfunction

  // Never zero, so a guard beat is told apart by its strobes
  function automatic logic [AxiStrbW-1:0] write_strb(int unsigned serial, int unsigned beat);
    return {AxiStrbW{1'b1}} >> ((serial + beat) % 8);
  endfunction

  function automatic logic [AxiDataW-1:0] read_data(int unsigned at_epoch, int unsigned serial,
                                                    int unsigned beat);
    return AxiDataW'({8'(at_epoch), 8'(beat), 32'(serial)});
  endfunction

  function automatic logic [EgressDataW-1:0] egress_data(int port, int unsigned serial,
                                                         int unsigned beat);
    return EgressDataW'({8'(port), 8'(beat), 32'(serial)});
  endfunction

  // Frames the engine itself ends with TUSER
  function automatic bit engine_abort(int unsigned serial);
    return serial % 7 == 3;
  endfunction

  function automatic bit is_abort(int port);
    return m_tlast[port] && m_tuser[port] && (m_tkeep[port] == EgressKeepW'(1)) &&
        (m_tdata[port] == '0);
  endfunction

  // ========================================================================
  // Engine stand-in, reset with the engine
  // ========================================================================

  write_c                   eng_aw_q        [         $];
  write_c                   eng_w_q         [         $];
  int unsigned              eng_writes_out;
  bit                       eng_read_busy   [    NumIds];
  int unsigned              eng_read_serial [    NumIds];
  int unsigned              eng_read_len    [    NumIds];
  int unsigned              eng_read_beat   [    NumIds];
  bit                       eng_frame_on    [  NumPorts];
  int unsigned              eng_frame_serial[  NumPorts];
  int unsigned              eng_frame_len   [  NumPorts];
  int unsigned              eng_frame_beat  [  NumPorts];
  bit                       eng_in_open     [NumIngress];
  int unsigned              eng_in_serial   [NumIngress];
  int unsigned              eng_in_beat     [NumIngress];
  bit                       eng_fresh;
  int unsigned              next_write;
  int unsigned              next_read;
  int unsigned              next_frame;
  bit          [NumIds-1:0] ids_at_reset;

  always @(posedge clk or negedge engine_rst_n) begin : engine
    write_c      burst;
    int          id;
    int unsigned serial;
    int unsigned beat;
    bit          last;
    bit          start;

    if (!engine_rst_n) begin
      eng_aw_q.delete();
      eng_w_q.delete();
      eng_writes_out = 0;
      eng_fresh      = 1'b1;
      for (int index = 0; index < NumIds; index++) eng_read_busy[index] = 1'b0;
      for (int port = 0; port < NumPorts; port++) eng_frame_on[port] = 1'b0;
      for (int index = 0; index < NumIngress; index++) eng_in_open[index] = 1'b0;
      e_aw_valid <= 1'b0;
      e_w_valid  <= 1'b0;
      e_ar_valid <= 1'b0;
      e_tvalid   <= '0;
    end else begin
      start = eager && eng_fresh;
      eng_fresh = 1'b0;

      // Handshakes of this edge
      if (e_aw_valid && e_aw_ready) begin
        void'(eng_aw_q.pop_front());
        eng_writes_out++;
      end
      if (e_w_valid && e_w_ready) begin
        eng_w_q[0].beat++;
        if (eng_w_q[0].beat > eng_w_q[0].len) void'(eng_w_q.pop_front());
      end
      if (e_b_valid && e_b_ready) begin
        if (eng_writes_out == 0) fail("write response reached the engine with none outstanding");
        else eng_writes_out--;
      end

      if (e_r_valid && e_r_ready) begin
        id = int'(e_r.id);
        serial = e_r.data[31:0];
        beat = 32'(e_r.data[39:32]);
        if (!eng_read_busy[id]) begin
          fail($sformatf("read data reached the engine on idle ID %0d", id));
        end else if (serial != eng_read_serial[id] || beat != eng_read_beat[id] ||
                     e_r.last != (beat == eng_read_len[id])) begin
          fail($sformatf(
               "ID %0d: read %0d beat %0d reached the engine, expected %0d beat %0d",
               id,
               serial,
               beat,
               eng_read_serial[id],
               eng_read_beat[id]
               ));
        end else begin
          eng_read_beat[id]++;
          if (e_r.last) eng_read_busy[id] = 1'b0;
        end
      end

      for (int index = 0; index < NumIngress; index++) begin
        if (e_in_valid[index] && e_in_ready[index]) begin
          serial = s_in_tag[index][31:0];
          beat   = 32'(s_in_tag[index][39:32]);
          if (!eng_in_open[index]) begin
            if (beat != 0) begin
              fail($sformatf(
                   "ingress %0d: engine got beat %0d of transfer %0d first", index, beat, serial));
            end
            eng_in_serial[index] = serial;
          end else if (serial != eng_in_serial[index] || beat != eng_in_beat[index] + 1) begin
            fail($sformatf(
                 "ingress %0d: engine got transfer %0d beat %0d after %0d beat %0d",
                 index,
                 serial,
                 beat,
                 eng_in_serial[index],
                 eng_in_beat[index]
                 ));
          end
          eng_in_beat[index] = beat;
          eng_in_open[index] = !s_in_last[index];
          if (s_in_last[index] && eng_in_serial[index] == serial) whole_transfers++;
        end
      end

      // Write bursts: AW first, W beats from the cycle their AW is shown
      if ((eng_w_q.size() < MaxOpenWrites) && (start || chance(write_pct))) begin
        burst        = new;
        burst.serial = next_write++;
        burst.epoch  = epoch;
        burst.len    = chance(20) ? 0 : random_range(0, MaxBurstBeats - 1);
        eng_aw_q.push_back(burst);
        eng_w_q.push_back(burst);
      end
      if (eng_aw_q.size() > 0) begin
        e_aw_valid <= 1'b1;
        e_aw <= make_addr(0, eng_aw_q[0].epoch, eng_aw_q[0].serial, eng_aw_q[0].len);
        eng_aw_q[0].shown = 1'b1;
      end else begin
        e_aw_valid <= 1'b0;
      end
      if (e_w_valid && !e_w_ready) begin
        // held
      end else if (eng_w_q.size() > 0 && eng_w_q[0].shown && (start || chance(80))) begin
        burst = eng_w_q[0];
        e_w_valid <= 1'b1;
        e_w.data  <= write_data(burst.serial, burst.beat);
        e_w.strb  <= write_strb(burst.serial, burst.beat);
        e_w.last  <= burst.beat == burst.len;
      end else begin
        e_w_valid <= 1'b0;
      end

      // Reads on the lowest free ID, or a random one
      if (e_ar_valid && !e_ar_ready) begin
        // held
      end else if (start || chance(read_pct)) begin
        id = -1;
        for (int index = NumIds - 1; index >= 0; index--) begin
          if (!eng_read_busy[index]) id = index;
        end
        if (id >= 0 && chance(50)) begin
          for (int tries = 0; tries < 4; tries++) begin
            beat = $urandom % NumIds;
            if (!eng_read_busy[beat]) id = int'(beat);
          end
        end
        if (id >= 0) begin
          eng_read_busy[id]   = 1'b1;
          eng_read_serial[id] = next_read++;
          eng_read_len[id]    = random_range(0, MaxBurstBeats - 1);
          eng_read_beat[id]   = 0;
          if (ids_at_reset[id]) begin
            ids_reused++;
            ids_at_reset[id] = 1'b0;
          end
          e_ar_valid <= 1'b1;
          e_ar <= make_addr(id, epoch, eng_read_serial[id], eng_read_len[id]);
        end else begin
          e_ar_valid <= 1'b0;
        end
      end else begin
        e_ar_valid <= 1'b0;
      end

      // Egress frames, with an occasional gap inside a frame
      for (int port = 0; port < NumPorts; port++) begin
        if (e_tvalid[port] && e_tready[port]) begin
          eng_frame_beat[port]++;
          if (eng_frame_beat[port] == eng_frame_len[port]) eng_frame_on[port] = 1'b0;
        end
        if (e_tvalid[port] && !e_tready[port]) continue;
        if (!eng_frame_on[port] && (start || chance(frame_pct))) begin
          eng_frame_on[port]     = 1'b1;
          eng_frame_serial[port] = next_frame++;
          eng_frame_len[port]    = random_range(1, 8);
          eng_frame_beat[port]   = 0;
        end
        if (eng_frame_on[port] && (start || chance(85))) begin
          last = eng_frame_beat[port] + 1 == eng_frame_len[port];
          e_tvalid[port] <= 1'b1;
          e_tdata[port]  <= egress_data(port, eng_frame_serial[port], eng_frame_beat[port]);
          e_tkeep[port]  <= last ? EgressKeepW'(32'h0000_FFFF) : '1;
          e_tlast[port]  <= last;
          e_tuser[port]  <= last && engine_abort(eng_frame_serial[port]);
        end else begin
          e_tvalid[port] <= 1'b0;
        end
      end
    end
  end

  // ========================================================================
  // Memory controller, MAC sinks and ingress sources, reset by por_n only
  // ========================================================================

  write_c                                        ctl_aw_open    [         $];
  w_beat_t                                       ctl_w          [         $];
  b_entry_t                                      ctl_b          [         $];
  read_c                                         ctl_reads      [         $];
  read_c                                         ctl_r_cur;
  bit                                            ctl_b_on;
  bit                                            ctl_r_on;
  bit          [  NumPorts-1:0]                  mac_open;
  int unsigned                                   mac_serial     [  NumPorts];
  int unsigned                                   mac_beat       [  NumPorts];
  bit          [  NumPorts-1:0]                  egress_owed;
  bit                                            w_held_owed;
  bit          [  NumPorts-1:0]                  egress_held_owed;
  bit          [NumIngress-1:0]                  src_on;
  bit          [NumIngress-1:0]                  src_open;
  int unsigned                                   src_serial     [NumIngress];
  int unsigned                                   src_len        [NumIngress];
  int unsigned                                   src_beat       [NumIngress];
  int unsigned                                   next_transfer;
  bit          [NumIngress-1:0]                  dropping;
  int unsigned                                   drop_serial    [NumIngress];
  bit                                            aw_owed;
  int unsigned                                   aw_owed_serial;
  bit                                            ar_owed;
  int unsigned                                   ar_owed_serial;
  longint                                        release_edge;

  // Pin values of the previous edge
  bit                                            prev_engine;
  bit                                            prev_aw_pend;
  axi_addr_t                                     prev_aw;
  bit                                            prev_ar_pend;
  axi_addr_t                                     prev_ar;
  bit                                            prev_w_pend;
  axi_wdata_t                                    prev_w;
  bit          [  NumPorts-1:0]                  prev_t_pend;
  logic        [  NumPorts-1:0][EgressDataW-1:0] prev_tdata;
  bit          [  NumPorts-1:0]                  prev_tlast;
  logic        [  NumPorts-1:0][EgressKeepW-1:0] prev_tkeep;
  bit          [  NumPorts-1:0]                  prev_tuser;

  function automatic void env_clear();
    foreach (model_count[index]) model_count[index] = 0;
    ctl_aw_open.delete();
    ctl_w.delete();
    ctl_b.delete();
    ctl_reads.delete();
    ctl_b_on     = 1'b0;
    ctl_r_on     = 1'b0;
    mac_open     = '0;
    egress_owed  = '0;
    w_held_owed  = 1'b0;
    egress_held_owed = '0;
    src_on       = '0;
    src_open     = '0;
    dropping     = '0;
    aw_owed      = 1'b0;
    ar_owed      = 1'b0;
    prev_engine  = 1'b0;
    prev_aw_pend = 1'b0;
    prev_ar_pend = 1'b0;
    prev_w_pend  = 1'b0;
    prev_t_pend  = '0;
  endfunction

  // Everything owed at the pins before the reset is settled once the engine
  // is out of reset, before it has driven anything
  function automatic void check_release();
    if (ctl_aw_open.size() != 0) begin
      fail($sformatf(
           "released with write %0d at beat %0d of %0d",
           ctl_aw_open[0].serial,
           ctl_aw_open[0].beat,
           ctl_aw_open[0].len + 1
           ));
    end
    if (ctl_w.size() != 0) fail($sformatf("released with %0d W beats and no AW", ctl_w.size()));
    if (ctl_b.size() != 0 || ctl_b_on) begin
      fail($sformatf("released with %0d write responses not taken", ctl_b.size()));
    end
    if (ctl_reads.size() != 0) begin
      fail($sformatf("released with %0d read bursts not returned", ctl_reads.size()));
    end
    if (w_held_owed) fail("released before the W beat pending at reset was accepted");
    if (aw_owed) fail("released before the AW pending at reset was accepted");
    if (ar_owed) fail("released before the AR pending at reset was accepted");
    for (int port = 0; port < NumPorts; port++) begin
      if (egress_owed[port] || egress_held_owed[port] || mac_open[port]) begin
        fail($sformatf("released with egress %0d frame not ended", port));
      end
    end
  endfunction

  // Counters against the model, in the middle of every cycle. A difference
  // is reported when it appears or changes, so that one miscount fails the
  // test in which it happens and not every test after it.
  logic [GuardCountW-1:0] count_offset[NumGuardCounts];

  initial foreach (count_offset[index]) count_offset[index] = '0;

  always @(negedge clk) begin : counter_check
    logic [GuardCountW-1:0] offset;
    for (int index = 0; index < NumGuardCounts; index++) begin
      offset = guard_count[index] - GuardCountW'(model_count[index]);
      if (offset != count_offset[index]) begin
        fail($sformatf("guard counter %s is %0d, expected %0d",
                       guard_count_e'(index), guard_count[index], model_count[index]));
        count_offset[index] = offset;
      end
    end
    count_checks++;
  end

  // Pins stay idle while the guard is in power-on reset
  always @(posedge clk) begin : power_on_idle
    if ((!por_n || !dut.guard_rst_n) && (m_aw_valid || m_w_valid || m_ar_valid || m_b_ready ||
                                         m_r_ready || m_tvalid != '0 || s_in_ready != '0)) begin
      fail("pin valid or ready high in power-on reset");
    end
  end

  // The engine enters reset on the third edge after rst_n falls. The
  // handshakes are stalled from the request up to that edge, so the state
  // that a test resets on is still there when the pins switch.
  always @(negedge engine_rst_n) begin : reset_marks
    freeze = 1'b0;
    epoch++;
    resets++;
    egress_owed = mac_open;
    frames_owed += $countones(mac_open);
    egress_held_owed = prev_t_pend;
    w_held_owed = prev_w_pend;
    aw_owed = prev_aw_pend;
    aw_owed_serial = 32'(prev_aw.addr[31:6]);
    ar_owed = prev_ar_pend;
    ar_owed_serial = 32'(prev_ar.addr[31:6]);
    for (int index = 0; index < NumIngress; index++) begin
      if (src_open[index]) begin
        dropping[index]    = 1'b1;
        drop_serial[index] = src_serial[index];
      end
    end
    for (int index = 0; index < NumIds; index++) ids_at_reset[index] = 1'b0;
    foreach (ctl_reads[index]) ids_at_reset[ctl_reads[index].id] = 1'b1;
    if (ctl_aw_open.size() > 0 && ctl_aw_open[0].beat > 0) resets_mid_write++;
    if (ctl_reads.size() > 0) resets_reads_out++;
    if (egress_owed != '0) resets_egress_open++;
    if (src_open != '0) resets_ingress_open++;
  end

  always @(posedge clk or negedge por_n) begin : environment
    write_c      burst;
    read_c       read;
    w_beat_t     beat;
    b_entry_t    response;
    int unsigned at_epoch;
    int          pick;
    int          ready_count;
    bit          seen;

    if (!por_n) begin
      env_clear();
      m_aw_ready   <= 1'b0;
      m_w_ready    <= 1'b0;
      m_ar_ready   <= 1'b0;
      m_b_valid    <= 1'b0;
      m_r_valid    <= 1'b0;
      m_tready     <= '0;
      s_in_valid   <= '0;
      e_in_ready_q <= '0;
      e_r_ready_q  <= 1'b0;
    end else begin
      cycle++;

      if (prev_engine && !engine_rst_n) model_count[GuardResets]++;

      if (engine_rst_n && !prev_engine && dut.guard_rst_n) begin
        check_release();
        release_edge = cycle;
      end

      // Pin rules, also across the reset edge
      if (prev_aw_pend && (!m_aw_valid || m_aw != prev_aw)) fail("AW changed before AWREADY");
      if (prev_ar_pend && (!m_ar_valid || m_ar != prev_ar)) fail("AR changed before ARREADY");
      if (prev_w_pend) begin
        if (!m_w_valid) fail("WVALID dropped before WREADY");
        else if (m_w != prev_w) fail("W changed before WREADY");
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (!prev_t_pend[port]) continue;
        if (!m_tvalid[port]) begin
          fail($sformatf("egress %0d TVALID dropped before TREADY", port));
        end else if (m_tdata[port] != prev_tdata[port] || m_tkeep[port] != prev_tkeep[port] ||
                     m_tlast[port] != prev_tlast[port] || m_tuser[port] != prev_tuser[port]) begin
          fail($sformatf("egress %0d beat changed before TREADY", port));
        end
      end

      // First accesses after a release
      if (first_check && engine_rst_n && prev_engine && cycle == release_edge + 1) begin
        if (m_aw_valid && m_aw_ready && m_w_valid && m_w_ready && m_ar_valid && m_ar_ready &&
            (m_tvalid & m_tready) == '1) begin
          first_cycle_hits++;
        end else begin
          fail("AW, W, AR or egress not taken in the engine's first cycle");
        end
      end
      if (first_check && engine_rst_n && !prev_engine) begin
        if ((s_in_valid & s_in_ready & e_in_valid & e_in_ready) != '1) begin
          fail("ingress beat not taken by the engine in its first cycle");
        end
      end

      // Write address
      if (m_aw_valid && m_aw_ready) begin
        burst        = new;
        burst.serial = 32'(m_aw.addr[31:6]);
        burst.epoch  = 32'(m_aw.addr[39:32]);
        burst.len    = 32'(m_aw.len);
        burst.beat   = 0;
        ctl_aw_open.push_back(burst);
        if (m_aw.id != '0) fail("write ID other than 0");
        if (!engine_rst_n) begin
          guard_aw_accepted++;
          model_count[GuardAwHeld]++;
        end
        if (aw_owed && burst.serial == aw_owed_serial) aw_owed = 1'b0;
      end

      // Write data, matched to bursts in AW order. The beat pending at the
      // reset is the engine's and is checked as such.
      if (m_w_valid && m_w_ready) begin
        beat.beat     = m_w;
        beat.in_reset = !engine_rst_n && !w_held_owed;
        ctl_w.push_back(beat);
        if (!engine_rst_n && w_held_owed) begin
          w_held_owed = 1'b0;
          w_held++;
          model_count[GuardWHeld]++;
          if (m_w.last) w_held_last++;
        end else if (!engine_rst_n) begin
          guard_w_beats++;
          model_count[GuardWZero]++;
        end
      end
      while (ctl_w.size() > 0 && ctl_aw_open.size() > 0) begin
        beat  = ctl_w.pop_front();
        burst = ctl_aw_open[0];
        if (beat.beat.last != (burst.beat == burst.len)) begin
          fail($sformatf(
               "write %0d beat %0d: WLAST %0d, burst of %0d beats",
               burst.serial,
               burst.beat,
               beat.beat.last,
               burst.len + 1
               ));
        end
        if (beat.in_reset) begin
          if (beat.beat.strb != '0)
            fail($sformatf("write %0d: beat in reset with strobes", burst.serial));
        end else if (beat.beat.data != write_data(
                burst.serial, burst.beat
            ) || beat.beat.strb != write_strb(
                burst.serial, burst.beat
            )) begin
          fail($sformatf(
               "write %0d beat %0d: data of write %0d beat %0d",
               burst.serial,
               burst.beat,
               beat.beat.data[31:0],
               beat.beat.data[39:32]
               ));
        end
        burst.beat++;
        if (burst.beat > burst.len) begin
          void'(ctl_aw_open.pop_front());
          response.epoch       = burst.epoch;
          response.ready_cycle = cycle + 64'(random_range(1, 20));
          ctl_b.push_back(response);
        end
      end

      // Write responses in order
      if (ctl_b_on && m_b_ready) begin
        response = ctl_b.pop_front();
        ctl_b_on = 1'b0;
        if (engine_rst_n && response.epoch != (epoch % 256)) begin
          fail("write response from before the reset reached the engine");
        end
        if (!engine_rst_n) begin
          guard_b_taken++;
          model_count[GuardBDrained]++;
        end
      end
      if (!ctl_b_on && ctl_b.size() > 0 && ctl_b[0].ready_cycle <= cycle && chance(70)) begin
        ctl_b_on = 1'b1;
        m_b_valid <= 1'b1;
        m_b       <= '{id: '0, resp: AxiRespOkay};
      end else if (!ctl_b_on) begin
        m_b_valid <= 1'b0;
      end

      // Read address
      if (m_ar_valid && m_ar_ready) begin
        foreach (ctl_reads[index]) begin
          if (ctl_reads[index].id == 32'(m_ar.id)) begin
            fail($sformatf("second read on ID %0d", m_ar.id));
          end
        end
        read             = new;
        read.id          = 32'(m_ar.id);
        read.serial      = 32'(m_ar.addr[31:6]);
        read.epoch       = 32'(m_ar.addr[39:32]);
        read.len         = 32'(m_ar.len);
        read.sent        = 0;
        read.ready_cycle = cycle + 64'(random_range(3, read_latency_max));
        ctl_reads.push_back(read);
        if (!engine_rst_n) begin
          guard_ar_accepted++;
          model_count[GuardArHeld]++;
        end
        if (ar_owed && read.serial == ar_owed_serial) ar_owed = 1'b0;
      end

      // Read data in any order between IDs, interleaved
      if (ctl_r_on && m_r_ready) begin
        read = ctl_r_cur;
        if (engine_rst_n && read.epoch != (epoch % 256)) begin
          fail($sformatf("read data of ID %0d from before the reset reached the engine", read.id));
        end
        if (!engine_rst_n) begin
          guard_r_taken++;
          model_count[GuardRDrained]++;
        end
        read.sent++;
        if (read.sent > read.len) begin
          foreach (ctl_reads[index]) begin
            if (ctl_reads[index] == read) begin
              ctl_reads.delete(index);
              break;
            end
          end
        end
        ctl_r_on = 1'b0;
      end
      if (!ctl_r_on) begin
        ready_count = 0;
        foreach (ctl_reads[index]) if (ctl_reads[index].ready_cycle <= cycle) ready_count++;
        if (ready_count > 0 && chance(r_valid_pct)) begin
          pick = $urandom % ready_count;
          foreach (ctl_reads[index]) begin
            if (ctl_reads[index].ready_cycle <= cycle) begin
              if (pick == 0) read = ctl_reads[index];
              pick--;
            end
          end
          ctl_r_cur = read;
          ctl_r_on  = 1'b1;
          m_r_valid <= 1'b1;
          m_r.id    <= AxiIdW'(read.id);
          m_r.data  <= read_data(read.epoch, read.serial, read.sent);
          m_r.resp  <= AxiRespOkay;
          m_r.last  <= read.sent == read.len;
        end else begin
          m_r_valid <= 1'b0;
        end
      end

      // MAC sinks
      for (int port = 0; port < NumPorts; port++) begin
        if (!(m_tvalid[port] && m_tready[port])) continue;
        if (is_abort(port)) begin
          if (engine_rst_n) fail($sformatf("egress %0d: abort beat from the engine", port));
          if (!egress_owed[port] || egress_held_owed[port])
            fail($sformatf("egress %0d: abort beat with no frame owed", port));
          egress_owed[port] = 1'b0;
          mac_open[port]    = 1'b0;
          abort_beats++;
          model_count[int'(GuardAbort0)+port]++;
          frames_ended++;
        end else begin
          if (!engine_rst_n && !egress_held_owed[port]) begin
            fail($sformatf("egress %0d: engine beat in reset", port));
          end else if (!engine_rst_n) begin
            egress_held_owed[port] = 1'b0;
            egress_owed[port] = !m_tlast[port];
            egress_held++;
            model_count[int'(GuardEgressHeld0)+port]++;
            if (m_tlast[port]) egress_held_last++;
            if (m_tlast[port] && mac_open[port]) frames_ended++;
            if (m_tuser[port]) egress_held_tuser++;
          end
          if (!mac_open[port]) begin
            mac_serial[port] = m_tdata[port][31:0];
            mac_beat[port]   = 0;
          end
          if (m_tkeep[port] != (m_tlast[port] ? EgressKeepW'(32'h0000_FFFF) : '1) ||
              m_tuser[port] != (m_tlast[port] && engine_abort(mac_serial[port]))) begin
            fail($sformatf("egress %0d: frame %0d beat %0d with wrong TKEEP or TUSER", port,
                           mac_serial[port], mac_beat[port]));
          end
          if (m_tdata[port] != egress_data(port, mac_serial[port], mac_beat[port])) begin
            fail($sformatf(
                 "egress %0d: frame %0d beat %0d, expected frame %0d beat %0d",
                 port,
                 m_tdata[port][31:0],
                 m_tdata[port][39:32],
                 mac_serial[port],
                 mac_beat[port]
                 ));
          end
          mac_beat[port]++;
          mac_open[port] = !m_tlast[port];
        end
      end

      // Ingress sources. A beat the engine did not see was discarded.
      for (int index = 0; index < NumIngress; index++) begin
        if (!(s_in_valid[index] && s_in_ready[index])) continue;
        seen = e_in_valid[index] && e_in_ready[index];
        if (!seen) begin
          model_count[(index == 0) ? int'(GuardIngestDrop) : int'(GuardReportDrop0) + index - 1]++;
          if (!(dropping[index] && drop_serial[index] == src_serial[index])) begin
            fail($sformatf("ingress %0d: beat of transfer %0d discarded", index, src_serial[index]
                 ));
          end
          if (s_in_last[index] && dropping[index]) begin
            dropping[index] = 1'b0;
            drops_done++;
            if (engine_rst_n) drops_after_release++;
          end
        end else if (dropping[index]) begin
          fail($sformatf("ingress %0d: engine got the rest of a transfer cut by reset", index));
        end
        src_open[index] = !s_in_last[index];
        src_beat[index]++;
        if (s_in_last[index]) src_on[index] = 1'b0;
      end
      for (int index = 0; index < NumIngress; index++) begin
        if (s_in_valid[index] && !s_in_ready[index]) continue;
        if (!src_on[index] && !sources_stop && chance(src_start_pct)) begin
          src_on[index]     = 1'b1;
          src_serial[index] = next_transfer++;
          src_len[index]    = random_range(1, 10);
          src_beat[index]   = 0;
        end
        if (src_on[index] && chance(src_valid_pct)) begin
          s_in_valid[index] <= 1'b1;
          s_in_tag[index]   <= 64'({8'(src_beat[index]), 32'(src_serial[index])});
          s_in_last[index]  <= src_beat[index] + 1 == src_len[index];
        end else begin
          s_in_valid[index] <= 1'b0;
        end
      end

      // Pin values for the next edge
      prev_engine  = engine_rst_n;
      prev_aw_pend = m_aw_valid && !m_aw_ready;
      prev_aw      = m_aw;
      prev_ar_pend = m_ar_valid && !m_ar_ready;
      prev_ar      = m_ar;
      prev_w_pend  = m_w_valid && !m_w_ready;
      prev_w       = m_w;
      prev_t_pend  = m_tvalid & ~m_tready;
      prev_tdata   = m_tdata;
      prev_tlast   = m_tlast;
      prev_tkeep   = m_tkeep;
      prev_tuser   = m_tuser;

      // Ready and valid choices for the next cycle
      m_aw_ready  <= !freeze && !hold_aw_ready && chance(aw_ready_pct);
      m_w_ready   <= !freeze && chance(w_ready_pct);
      m_ar_ready  <= !freeze && !hold_ar_ready && chance(ar_ready_pct);
      e_r_ready_q <= !freeze && chance(engine_ready_pct);
      for (int port = 0; port < NumPorts; port++) begin
        m_tready[port] <= !freeze && chance(mac_ready_pct);
      end
      for (int index = 0; index < NumIngress; index++) begin
        e_in_ready_q[index] <= !freeze && chance(engine_ready_pct);
      end
    end
  end

  // ========================================================================
  // Test steps
  // ========================================================================

  typedef enum int {
    CondMidWrite,
    CondReads,
    CondEgress,
    CondIngress,
    CondPending,
    CondSourcesIdle,
    CondWStall,
    CondEgressStall,
    CondAny
  } condition_e;

  function automatic bit condition_met(condition_e condition);
    int outstanding;
    if (!engine_rst_n) return 1'b0;
    case (condition)
      CondMidWrite: begin
        return ctl_aw_open.size() > 0 && ctl_aw_open[0].beat > 0 &&
            ctl_aw_open[0].len >= 2 && ctl_aw_open[0].beat < ctl_aw_open[0].len;
      end
      CondReads: begin
        outstanding = 0;
        foreach (ctl_reads[index]) if (ctl_reads[index].sent < ctl_reads[index].len) outstanding++;
        return outstanding >= 6;
      end
      CondEgress: return mac_open == '1;
      CondIngress: return src_open[0] && (src_open[1] || src_open[2]);
      CondPending: return prev_aw_pend && prev_ar_pend;
      CondSourcesIdle: return src_open == '0 && s_in_valid == '0 && src_on == '0;
      CondWStall: return prev_engine && prev_w_pend;
      CondEgressStall: return prev_engine && prev_t_pend != '0;
      default: return 1'b1;
    endcase
  endfunction

  task automatic set_defaults();
    aw_ready_pct     = 70;
    w_ready_pct      = 70;
    ar_ready_pct     = 70;
    r_valid_pct      = 80;
    mac_ready_pct    = 75;
    src_valid_pct    = 70;
    src_start_pct    = 40;
    engine_ready_pct = 75;
    write_pct        = 30;
    read_pct         = 40;
    frame_pct        = 30;
    read_latency_max = 40;
    hold_aw_ready    = 1'b0;
    freeze           = 1'b0;
    hold_ar_ready    = 1'b0;
    sources_stop     = 1'b0;
    eager            = 1'b0;
    first_check      = 1'b0;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Polls one nanosecond after each edge, when every process has run
  task automatic wait_for(condition_e condition, output bit met);
    met = 1'b0;
    for (int count = 0; count < WaitLimit; count++) begin
      @(posedge clk);
      #1;
      if (condition_met(condition)) begin
        met = 1'b1;
        return;
      end
    end
    fail($sformatf("condition %s not reached in %0d cycles", condition.name(), WaitLimit));
  endtask

  task automatic wait_release();
    for (int count = 0; count < WaitLimit; count++) begin
      if (engine_rst_n) return;
      @(posedge clk);
      #1;
    end
    fail("engine not released");
  endtask

  // Falls between edges and stays low across at least two edges, the
  // shortest reset that the guard's synchronizer is sure to see. Delays are
  // never zero, because after a zero delay Verilator 5.052 can miss the
  // change of rst_n in the continuous assignments of the DUT.
  task automatic pulse_reset(int low_cycles);
    freeze = engine_rst_n;
    #(random_range(1, 5));
    rst_n = 1'b0;
    repeat ((low_cycles < 2) ? 2 : low_cycles) @(posedge clk);
    #(random_range(1, 8));
    rst_n = 1'b1;
    while (engine_rst_n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_on(condition_e condition, int rounds, int max_low);
    bit met;
    for (int round = 0; round < rounds; round++) begin
      wait_for(condition, met);
      if (!met) return;
      pulse_reset(random_range(0, max_low));
      wait_release();
      run_cycles(random_range(20, 200));
    end
  endtask

  task automatic begin_test(string name);
    set_defaults();
    errors_at_start = errors;
    first_error     = "";
    $display("---- %s", name);
  endtask

  task automatic end_test(string name, bit covered, string cover_text);
    // Let the pins settle so that late faults still count here
    run_cycles(300);
    if (!covered) fail($sformatf("case not reached: %s", cover_text));
    if (errors == errors_at_start) begin
      $display("PASS port_guard_%s", name);
      tests_passed++;
    end else begin
      $display("FAIL port_guard_%s: %s (%0d errors)", name, first_error, errors - errors_at_start);
      tests_failed++;
    end
  endtask

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic test_pass_through();
    int writes;
    int transfers;
    begin_test("pass_through");
    writes = next_write;
    transfers = whole_transfers;
    run_cycles(4000);
    end_test("pass_through", next_write - writes > 200 && whole_transfers - transfers > 100,
             "write bursts and ingress transfers");
  endtask

  task automatic test_mid_write();
    int count_start;
    int beats_start;
    begin_test("reset_mid_write");
    count_start = resets_mid_write;
    beats_start = guard_w_beats;
    reset_on(CondMidWrite, Rounds, 6);
    end_test("reset_mid_write",
             resets_mid_write - count_start >= Rounds && guard_w_beats > beats_start,
             "AW accepted with W beats due");
  endtask

  task automatic test_reads();
    int count_start;
    int beats_start;
    begin_test("reset_reads_outstanding");
    count_start = ids_reused;
    beats_start = guard_r_taken;
    read_latency_max = 90;
    read_pct = 90;
    reset_on(CondReads, Rounds, 4);
    end_test("reset_reads_outstanding", ids_reused > count_start && guard_r_taken > beats_start,
             "IDs with reads at reset reused after it");
  endtask

  task automatic test_egress();
    int count_start;
    int owed_start;
    begin_test("reset_mid_egress");
    count_start   = frames_ended;
    owed_start    = frames_owed;
    mac_ready_pct = 50;
    reset_on(CondEgress, Rounds, 4);
    end_test("reset_mid_egress", frames_ended - count_start >= frames_owed - owed_start &&
             frames_owed - owed_start >= Rounds, "frames open at the reset edge ended in reset");
  endtask

  task automatic test_ingress();
    int count_start;
    int late_start;
    begin_test("reset_mid_ingress");
    count_start = drops_done;
    late_start = drops_after_release;
    src_valid_pct = 10;
    read_latency_max = 8;
    write_pct = 3;
    read_pct = 5;
    reset_on(CondIngress, Rounds, 1);
    end_test("reset_mid_ingress",
             drops_done - count_start >= Rounds && drops_after_release > late_start,
             "transfers cut by reset and drops after release");
  endtask

  task automatic test_pending();
    bit met;
    int aw_start;
    int ar_start;
    int w_start;
    begin_test("reset_aw_ar_pending");
    aw_start = guard_aw_accepted;
    ar_start = guard_ar_accepted;
    w_start  = w_held;
    for (int round = 0; round < Rounds; round++) begin
      hold_aw_ready = 1'b1;
      hold_ar_ready = 1'b1;
      w_ready_pct   = 10;
      wait_for(CondPending, met);
      if (!met) break;
      fork
        pulse_reset(random_range(1, 4));
        begin
          run_cycles(random_range(2, 12));
          hold_aw_ready = 1'b0;
          hold_ar_ready = 1'b0;
          w_ready_pct   = 70;
        end
      join
      wait_release();
      run_cycles(random_range(20, 100));
    end
    end_test("reset_aw_ar_pending",
             guard_aw_accepted > aw_start && guard_ar_accepted > ar_start && w_held > w_start,
             "AW, AR and W pending at reset");
  endtask

  // The reset falls in the cycle after an edge at which the beat waited
  task automatic test_w_stalled();
    bit met;
    int held_start;
    int last_start;
    begin_test("reset_w_stalled");
    held_start = w_held;
    last_start = w_held_last;
    for (int round = 0; round < Rounds; round++) begin
      w_ready_pct = 10;
      write_pct   = 60;
      wait_for(CondWStall, met);
      if (!met) break;
      fork
        pulse_reset(random_range(0, 4));
        begin
          run_cycles(random_range(1, 20));
          w_ready_pct = 70;
        end
      join
      wait_release();
      run_cycles(random_range(20, 100));
    end
    end_test("reset_w_stalled",
             w_held - held_start >= Rounds && w_held_last > last_start &&
             (w_held - held_start) > (w_held_last - last_start),
             "W beats held at reset, last and not last of their burst");
  endtask

  task automatic test_egress_stalled();
    bit met;
    int held_start;
    int last_start;
    begin_test("reset_egress_stalled");
    held_start = egress_held;
    last_start = egress_held_last;

    // No AXI traffic, so that only the held beat can delay the release
    write_pct = 0;
    read_pct  = 0;
    run_cycles(300);

    // Rounds go on until every held kind has been seen, up to eight times
    // the usual count, because a held TUSER beat is rare on some seeds
    for (int round = 0; round < 8 * Rounds; round++) begin
      if (round >= Rounds && egress_held_last > last_start &&
          (egress_held - held_start) > (egress_held_last - last_start) && egress_held_tuser > 0)
        break;
      mac_ready_pct = 10;
      frame_pct     = 60;
      wait_for(CondEgressStall, met);
      if (!met) break;
      fork
        pulse_reset(random_range(0, 4));
        begin
          // The MAC may hold the beat past the third edge after rst_n rises
          mac_ready_pct = 0;
          run_cycles(random_range(1, 20));
          mac_ready_pct = 75;
        end
      join
      wait_release();
      run_cycles(random_range(20, 100));
    end
    end_test("reset_egress_stalled",
             egress_held - held_start >= Rounds && egress_held_last > last_start &&
             (egress_held - held_start) > (egress_held_last - last_start) &&
             egress_held_tuser > 0,
             "egress beats held at reset, with and without TLAST, and with TUSER");
  endtask

  task automatic test_random();
    int held_start;
    begin_test("reset_random");
    held_start = egress_held;
    for (int round = 0; round < 3 * Rounds; round++) begin
      aw_ready_pct  = random_range(20, 100);
      w_ready_pct   = random_range(20, 100);
      ar_ready_pct  = random_range(20, 100);
      mac_ready_pct = random_range(20, 100);
      run_cycles(random_range(1, 60));
      pulse_reset(random_range(0, 8));
      wait_release();
    end
    end_test("reset_random", egress_held > held_start, "pending egress beat held at reset");
  endtask

  task automatic test_first_cycle();
    bit met;
    int count_start;
    begin_test("first_cycle_access");
    count_start = first_cycle_hits;
    for (int round = 0; round < 8; round++) begin
      sources_stop = 1'b1;
      wait_for(CondSourcesIdle, met);
      if (!met) break;
      pulse_reset(random_range(1, 4));
      aw_ready_pct     = 100;
      w_ready_pct      = 100;
      ar_ready_pct     = 100;
      mac_ready_pct    = 100;
      engine_ready_pct = 100;
      src_valid_pct    = 100;
      src_start_pct    = 100;
      sources_stop     = 1'b0;
      eager            = 1'b1;
      first_check      = 1'b1;
      wait_release();
      run_cycles(3);
      set_defaults();
      run_cycles(random_range(20, 100));
    end
    end_test("first_cycle_access", first_cycle_hits - count_start == 8, "eight releases");
  endtask

  // rst_n falls anywhere in a cycle, also one nanosecond before an edge,
  // with traffic running. The engine reset and the select switch on the
  // third edge after the fall and after the rise, and not before.
  task automatic test_reset_edge();
    int late;
    begin_test("reset_edge");
    late = 0;
    for (int round = 0; round < Rounds; round++) begin
      run_cycles(random_range(10, 100));
      if (round % 4 == 0) begin
        #8;
        late++;
      end else begin
        #(random_range(1, 8));
      end
      rst_n = 1'b0;
      for (int edge_index = 1; edge_index <= 3; edge_index++) begin
        @(posedge clk);
        #1;
        if (engine_run != engine_rst_n) fail("select and engine reset differ");
        if (edge_index < 3 && !engine_rst_n) begin
          fail($sformatf("engine in reset on edge %0d after rst_n falls", edge_index));
        end else if (edge_index == 3 && engine_rst_n) begin
          fail("engine not in reset on the third edge after rst_n falls");
        end
      end
      run_cycles(random_range(1, 3));
      #(random_range(1, 8));
      rst_n = 1'b1;
      for (int edge_index = 1; edge_index < 3; edge_index++) begin
        @(posedge clk);
        #1;
        if (engine_rst_n) fail($sformatf("engine released on edge %0d after rst_n rises",
                                         edge_index));
      end
      wait_release();
    end
    end_test("reset_edge", late == Rounds / 4, "rst_n falling one nanosecond before an edge");
  endtask

  // The counters are compared with the model in every cycle. This test
  // requires that every counter has counted since the power-on reset.
  task automatic test_counters();
    bit every;
    begin_test("counters");
    pulse_reset(2);
    wait_release();
    run_cycles(100);
    every = 1'b1;
    foreach (model_count[index]) if (model_count[index] == 0) every = 1'b0;
    $display("cover counters before power-on reset %0p", model_count);
    end_test("counters", every, "every guard counter non-zero");
  endtask

  task automatic test_por();
    int writes;
    begin_test("por_only");
    for (int round = 0; round < 8; round++) begin
      run_cycles(random_range(20, 300));
      #(random_range(1, 5));

      // Half the rounds cut a drain in progress
      if (round % 2 == 1) begin
        hold_aw_ready = 1'b1;
        rst_n = 1'b0;
        run_cycles(random_range(1, 4));
        #(random_range(1, 5));
      end
      por_n = 1'b0;
      hold_aw_ready = 1'b0;
      run_cycles(random_range(1, 6));
      #(random_range(1, 5));
      por_n = 1'b1;
      rst_n = 1'b1;
      wait_release();
    end
    writes = next_write;
    run_cycles(1000);
    pulse_reset(3);
    wait_release();
    end_test("por_only", next_write - writes > 50, "traffic after power-on reset");
  endtask

  // ========================================================================
  // Sequence
  // ========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_defaults();
    por_n  = 1'b0;
    rst_n  = 1'b0;
    errors = 0;
    run_cycles(4);
    #3;
    por_n = 1'b1;
    rst_n = 1'b1;
    wait_release();

    test_pass_through();
    test_mid_write();
    test_reads();
    test_egress();
    test_ingress();
    test_pending();
    test_w_stalled();
    test_egress_stalled();
    test_random();
    test_first_cycle();
    test_reset_edge();
    test_counters();
    test_por();

    $display("cover resets %0d, mid write %0d, reads out %0d, egress owed %0d, ingress open %0d",
             resets, resets_mid_write, resets_reads_out, resets_egress_open, resets_ingress_open);
    $display("cover guard AW %0d, AR %0d, W beats %0d, B %0d, R beats %0d, aborts %0d",
             guard_aw_accepted, guard_ar_accepted, guard_w_beats, guard_b_taken, guard_r_taken,
             abort_beats);
    $display("cover drops %0d (%0d after release), whole transfers %0d, IDs reused %0d",
             drops_done, drops_after_release, whole_transfers, ids_reused);
    $display("cover held W beats %0d (%0d last), held egress beats %0d (%0d last, %0d TUSER)",
             w_held, w_held_last, egress_held, egress_held_last, egress_held_tuser);
    $display("cover first-cycle releases %0d", first_cycle_hits);
    $display("cover counters checked in %0d cycles, last values %0p", count_checks, model_count);
    $display("tb_port_guard: %0d passed, %0d failed, seed %0d", tests_passed, tests_failed, seed);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL port_guard_watchdog: run passed %0d cycles", WatchdogCycles);
    $fatal(1, "tb_port_guard: watchdog");
  end

endmodule
