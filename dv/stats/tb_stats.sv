// ==========================================================================
// tb_stats.sv : statistics counter RAM unit testbench
// ==========================================================================

module tb_stats;

  import jsn_pkg::*;

`ifdef TB_CFG_SMALL
  localparam jsn_cfg_t Cfg = JsnCfgSmall;
`else
  localparam jsn_cfg_t Cfg = JsnCfgFull;
`endif
  localparam int Streams = Cfg.num_streams;
  localparam int Paths = Cfg.num_paths;
  localparam int Ports = Cfg.num_ports;
  localparam int StreamBase = 0;
  localparam int PathBase = Streams * NumStreamStats;
  localparam int PortBase = PathBase + Paths * NumPathStats;
  localparam int Counters = PortBase + Ports * NumPortStats;
  localparam int ReadLatency = 3;
  localparam int ReadGap = 3;
  localparam int SpecLag = 32;
  localparam int MaxAmount = 2 ** StatAmountW - 1;
  localparam int MaxDropCount = 2 ** EventCountW - 1;
  localparam int MaxFrameBeats = 500;
  localparam int Watchdog = 4_000_000;

  // ========================================================================
  // Settings and results
  // ========================================================================

  string       test_name;
  int unsigned seed;
  int unsigned cycles;
  int          bound_lag;
  int unsigned errors;
  int unsigned checks;
  int unsigned exact_checks;
  int unsigned window_reads;
  longint      now;

  // Cases reached
  int unsigned hit_port_meet;
  int unsigned hit_same_path_meet;
  int unsigned hit_same_stream_meet;
  int unsigned hit_event_meet;
  int unsigned hit_back_to_back;
  int unsigned hit_one_beat;
  int unsigned hit_abort;
  int unsigned hit_max_amount;
  int unsigned hit_reset_read;
  int unsigned hit_busy_read;
  int unsigned hit_wrap;
  int unsigned hit_drop_count;
  int unsigned hit_burst;
  longint      wait_max;
  int unsigned hit_spill;

  function automatic void fail(string reason);
    errors++;
    if (errors <= 20) $display("FAIL %s: %s (cycle %0d)", test_name, reason, now);
  endfunction

  function automatic int urand(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ========================================================================
  // Design under test, clocked through its own gate
  // ========================================================================

  logic                                      clk;
  logic                                      dut_clk;
  logic                                      rst_n;
  logic                                      commit_valid;
  stat_stream_t                              commit;
  logic                                      protocol_valid;
  stat_stream_t                              protocol;
  logic                                      reclaim_valid;
  stat_stream_t                              reclaim;
  logic                                      drop_valid;
  event_t                                    drop;
  logic                                      unrec_valid;
  event_t                                    unrec;
  logic                                      decrease_valid;
  logic         [PathW-1:0]                  decrease_path;
  logic         [Ports-1:0]                  depart_valid;
  depart_t                                   depart         [Ports];
  logic         [Ports-1:0]                  egress_beat;
  logic         [Ports-1:0][EgressKeepW-1:0] egress_keep;
  logic         [Ports-1:0]                  egress_last;
  logic         [Ports-1:0]                  egress_user;
  logic                                      read_valid;
  stat_read_t                                read;
  logic                                      read_rsp_valid;
  logic         [StatW-1:0]                  read_data;
  logic                                      active;

  initial clk = 1'b0;
  always #5 clk = ~clk;

`ifdef TB_UNGATED
  assign dut_clk = clk;
`else
  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (active),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );
`endif

  jsn_stats #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (dut_clk),
      .rst_n           (rst_n),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .protocol_valid_i(protocol_valid),
      .protocol_i      (protocol),
      .reclaim_valid_i (reclaim_valid),
      .reclaim_i       (reclaim),
      .drop_valid_i    (drop_valid),
      .drop_i          (drop),
      .unrec_valid_i   (unrec_valid),
      .unrec_i         (unrec),
      .decrease_valid_i(decrease_valid),
      .decrease_path_i (decrease_path),
      .depart_valid_i  (depart_valid),
      .depart_i        (depart),
      .egress_beat_i   (egress_beat),
      .egress_keep_i   (egress_keep),
      .egress_last_i   (egress_last),
      .egress_user_i   (egress_user),
      .read_valid_i    (read_valid),
      .read_i          (read),
      .read_rsp_valid_o(read_rsp_valid),
      .read_data_o     (read_data),
      .active_o        (active)
  );

  // ========================================================================
  // Reference model
  // ========================================================================

  // Counter values with every count so far, and with the counts at least
  // SpecLag and bound_lag cycles old
  typedef struct {
    longint          cycle;
    int              id;
    longint unsigned amount;
  } count_t;

  longint unsigned model_now  [Counters];
  longint unsigned model_spec [Counters];
  longint unsigned model_bound[Counters];
  count_t          spec_log   [       $];
  count_t          bound_log  [       $];

  function automatic int stream_id(int stream, int counter);
    return StreamBase + stream * NumStreamStats + counter;
  endfunction

  function automatic int path_id(int path, int counter);
    return PathBase + path * NumPathStats + counter;
  endfunction

  function automatic int port_id(int port, int counter);
    return PortBase + port * NumPortStats + counter;
  endfunction

  function automatic void count(int id, longint unsigned amount);
    count_t entry;
    if (amount == 0) return;
    model_now[id] += amount;
    entry = '{cycle: now, id: id, amount: amount};
    spec_log.push_back(entry);
    bound_log.push_back(entry);
  endfunction

  function automatic void age_model();
    while (spec_log.size() != 0 && spec_log[0].cycle <= now - SpecLag) begin
      model_spec[spec_log[0].id] += spec_log[0].amount;
      void'(spec_log.pop_front());
    end
    while (bound_log.size() != 0 && bound_log[0].cycle <= now - bound_lag) begin
      model_bound[bound_log[0].id] += bound_log[0].amount;
      void'(bound_log.pop_front());
    end
  endfunction

  function automatic void clear_model();
    for (int id = 0; id < Counters; id++) begin
      model_now[id]   = 0;
      model_spec[id]  = 0;
      model_bound[id] = 0;
    end
    spec_log.delete();
    bound_log.delete();
  endfunction

  function automatic string counter_name(int id);
    if (id < PathBase) begin
      return $sformatf(
          "stream %0d counter %0d",
          (id - StreamBase) / NumStreamStats,
          (id - StreamBase) % NumStreamStats
      );
    end
    if (id < PortBase) begin
      return $sformatf("path %0d counter %0d", (id - PathBase) / NumPathStats,
                       (id - PathBase) % NumPathStats);
    end
    return $sformatf(
        "port %0d counter %0d", (id - PortBase) / NumPortStats, (id - PortBase) % NumPortStats
    );
  endfunction

  function automatic stat_read_t read_of(int id);
    stat_read_t request;
    if (id < PathBase) begin
      request.region  = StatRegionStream;
      request.index   = StreamW'((id - StreamBase) / NumStreamStats);
      request.counter = 4'((id - StreamBase) % NumStreamStats);
    end else if (id < PortBase) begin
      request.region  = StatRegionPath;
      request.index   = StreamW'((id - PathBase) / NumPathStats);
      request.counter = 4'((id - PathBase) % NumPathStats);
    end else begin
      request.region  = StatRegionPort;
      request.index   = StreamW'((id - PortBase) / NumPortStats);
      request.counter = 4'((id - PortBase) % NumPortStats);
    end
    return request;
  endfunction

  // ========================================================================
  // Reads in flight
  // ========================================================================

  typedef struct {
    longint          due;
    int              id;
    longint unsigned spec_low;
    longint unsigned bound_low;
    longint unsigned high;
  } pending_t;

  pending_t pending   [$];
  longint   last_read;

  // The value may hold any subset of the counts newer than the lag, so it
  // lies between the lagged value and the current one (modulo 2^64)
  function automatic void check_response();
    pending_t        expect_read;
    longint unsigned window;
    if (pending.size() != 0 && pending[0].due == now) begin
      expect_read = pending.pop_front();
      checks++;
      if (!read_rsp_valid) begin
        fail($sformatf("no response to the read of %s", counter_name(expect_read.id)));
        return;
      end
      window = expect_read.high - expect_read.spec_low;
      if (window == 0) exact_checks++;
      else window_reads++;
      if (read_data - expect_read.spec_low > window) begin
        fail($sformatf(
             "%s read 0x%016h, model 0x%016h to 0x%016h",
             counter_name(
                 expect_read.id
             ),
             read_data,
             expect_read.spec_low,
             expect_read.high
             ));
      end else if (read_data - expect_read.bound_low > expect_read.high - expect_read.bound_low) begin
        fail($sformatf(
             "%s read 0x%016h misses counts %0d cycles old (model 0x%016h)",
             counter_name(
                 expect_read.id
             ),
             read_data,
             bound_lag,
             expect_read.bound_low
             ));
      end
    end else if (read_rsp_valid) begin
      fail("response without a read");
    end
  endfunction

  function automatic void issue_read(int id);
    pending_t entry;
    read_valid = 1'b1;
    read = read_of(id);
    last_read = now;
    entry = '{
        due: now + ReadLatency,
        id: id,
        spec_low: model_spec[id],
        bound_low: model_bound[id],
        high: model_now[id]
    };
    pending.push_back(entry);
    if (u_dut.active_o && u_dut.bank_busy) hit_busy_read++;
  endfunction

  function automatic bit read_allowed();
    return (now - last_read >= ReadGap) && rst_n;
  endfunction

  // ========================================================================
  // Traffic
  // ========================================================================

  // Knobs, in percent per cycle
  int      commit_rate;
  int      frame_rate;
  int      beat_rate;
  int      rare_rate;
  int      decrease_rate;
  int      read_rate;
  int      hot_rate;
  int      one_beat_rate;
  int      long_rate;
  int      abort_rate;
  int      max_amount_rate;
  bit      traffic_on;

  // Source spacing
  longint  last_commit;
  longint  last_decrease;
  longint  last_depart     [Ports];
  longint  last_end        [Ports];
  int      last_end_path   [Ports];

  // Open frames
  bit      frame_open      [Ports];
  int      frame_beats_left[Ports];
  depart_t frame_info      [Ports];
  longint  frame_bytes     [Ports];

  function automatic int pick_stream();
    if (chance(hot_rate)) return urand(0, (Streams > 2) ? 1 : 0);
    return urand(0, Streams - 1);
  endfunction

  function automatic int pick_path();
    if (chance(hot_rate)) return urand(0, (Paths > 2) ? 1 : 0);
    return urand(0, Paths - 1);
  endfunction

  function automatic int pick_amount();
    int choice;
    choice = urand(0, 99);
    if (choice < max_amount_rate) begin
      hit_max_amount++;
      return MaxAmount - urand(0, 3);
    end
    if (choice < max_amount_rate + 5) return 0;
    if (choice < 60) return urand(1, 9000);
    return urand(0, MaxAmount);
  endfunction

  function automatic void clear_inputs();
    commit_valid   = 1'b0;
    commit         = '0;
    protocol_valid = 1'b0;
    protocol       = '0;
    reclaim_valid  = 1'b0;
    reclaim        = '0;
    drop_valid     = 1'b0;
    drop           = '0;
    unrec_valid    = 1'b0;
    unrec          = '0;
    decrease_valid = 1'b0;
    decrease_path  = '0;
    depart_valid   = '0;
    egress_beat    = '0;
    egress_keep    = '0;
    egress_last    = '0;
    egress_user    = '0;
    read_valid     = 1'b0;
    read           = '0;
    for (int port = 0; port < Ports; port++) depart[port] = '0;
  endfunction

  function automatic void reset_sources();
    last_commit   = -100;
    last_decrease = -100;
    last_read     = -100;
    for (int port = 0; port < Ports; port++) begin
      last_depart[port]   = -100;
      last_end[port]      = -100;
      last_end_path[port] = -1;
      frame_open[port]    = 1'b0;
    end
  endfunction

  function automatic void drive_commit(int stream, int amount);
    commit_valid  = 1'b1;
    commit.stream = StreamW'(stream);
    commit.amount = StatAmountW'(amount);
    last_commit   = now;
    count(stream_id(stream, StatPacketsIngested), 1);
    count(stream_id(stream, StatBytesIngested), longint'(amount));
  endfunction

  // The ingest sends 1, and the counter adds whatever amount it is given
  function automatic void drive_protocol(int stream);
    int amount;
    amount          = chance(80) ? 1 : pick_amount();
    protocol_valid  = 1'b1;
    protocol.stream = StreamW'(stream);
    protocol.amount = StatAmountW'(amount);
    count(stream_id(stream, StatProtocolErrors), longint'(amount));
  endfunction

  function automatic void drive_reclaim(int stream, int amount);
    reclaim_valid  = 1'b1;
    reclaim.stream = StreamW'(stream);
    reclaim.amount = StatAmountW'(amount);
    count(stream_id(stream, StatEarlyReclaims), longint'(amount));
  endfunction

  // Every drop kind adds the packets of its event
  function automatic void drive_drop(int stream, event_kind_e kind, int packets);
    drop_valid  = 1'b1;
    drop.stream = StreamW'(stream);
    drop.kind   = kind;
    drop.number = $urandom;
    drop.count  = EventCountW'(packets);
    if (kind == EvDropOldest || kind == EvDropWrite || kind == EvDropWriteStop) begin
      count(stream_id(stream, StatDrops), longint'(packets));
      if (packets > 1) hit_drop_count++;
    end
  endfunction

  function automatic int pick_drop_count(event_kind_e kind);
    if (kind != EvDropWrite && kind != EvDropWriteStop) return 1;
    if (chance(20)) return MaxDropCount;
    return urand(1, chance(50) ? 4 : MaxDropCount);
  endfunction

  function automatic void drive_unrec(int stream);
    unrec_valid  = 1'b1;
    unrec.stream = StreamW'(stream);
    unrec.kind   = EvUnrecoverable;
    unrec.number = $urandom;
    count(stream_id(stream, StatUnrecoverable), 1);
  endfunction

  function automatic void drive_decrease(int path);
    decrease_valid = 1'b1;
    decrease_path  = PathW'(path);
    last_decrease  = now;
    count(path_id(path, StatPathRateDecreases), 1);
  endfunction

  function automatic void start_frame(int port, int beats, frame_kind_e kind, int stream, int path);
    depart_t info;
    info                   = '0;
    info.port              = PortW'(port);
    info.kind              = kind;
    info.stream            = StreamW'(stream);
    info.path              = PathW'(path);
    info.seq               = $urandom;
    info.time_low          = $urandom;
    info.bytes             = LenW'($urandom);
    depart_valid[port]     = 1'b1;
    depart[port]           = info;
    frame_open[port]       = 1'b1;
    frame_info[port]       = info;
    frame_beats_left[port] = beats;
    frame_bytes[port]      = 0;
    last_depart[port]      = now;
    if (beats == 1) hit_one_beat++;
  endfunction

  // One accepted beat of the open frame, counted when it is the last
  function automatic void drive_beat(int port, int keep_count, bit abort);
    int bytes;
    bytes             = keep_count;
    egress_beat[port] = 1'b1;
    egress_keep[port] = (keep_count >= EgressKeepW) ? '1 : EgressKeepW'((1 << keep_count) - 1);
    frame_bytes[port] += bytes;
    frame_beats_left[port]--;
    if (frame_beats_left[port] == 0) begin
      egress_last[port] = 1'b1;
      egress_user[port] = abort;
      frame_open[port]  = 1'b0;
      if (abort) hit_abort++;
      unique case (frame_info[port].kind)
        KindData:   count(stream_id(frame_info[port].stream, StatPacketsSent), 1);
        KindRetx:   count(stream_id(frame_info[port].stream, StatRetransmitted), 1);
        KindParity: count(stream_id(frame_info[port].stream, StatParityFrames), 1);
        default:    count(stream_id(frame_info[port].stream, StatProbes), 1);
      endcase
      count(path_id(frame_info[port].path, StatPathFrames), 1);
      count(path_id(frame_info[port].path, StatPathBytes), longint'(frame_bytes[port]));
      count(port_id(port, StatPortFrames), 1);
      count(port_id(port, StatPortBytes), longint'(frame_bytes[port]));
      if (abort) count(port_id(port, StatPortAborts), 1);
      if (last_end_path[port] == frame_info[port].path && last_end[port] == now - 1) begin
        hit_back_to_back++;
      end
      last_end[port]      = now;
      last_end_path[port] = frame_info[port].path;
    end
  endfunction

  function automatic int pick_beats();
    if (chance(one_beat_rate)) return 1;
    if (chance(long_rate)) return urand(64, MaxFrameBeats);
    return urand(2, 6);
  endfunction

  function automatic void random_ports();
    for (int port = 0; port < Ports; port++) begin
      if (!frame_open[port]) begin
        if (now - last_depart[port] >= 3 && chance(frame_rate)) begin
          start_frame(port, pick_beats(), frame_kind_e'(urand(0, 3)), pick_stream(), pick_path());
          drive_beat(port, (frame_beats_left[port] == 1) ? urand(1, EgressKeepW) : EgressKeepW,
                     chance(abort_rate));
        end
      end else if (chance(beat_rate)) begin
        drive_beat(port, (frame_beats_left[port] == 1) ? urand(1, EgressKeepW) : (chance(90
                   ) ? EgressKeepW : urand(1, EgressKeepW)), chance(abort_rate));
      end
    end
    if (egress_last == '1) begin
      hit_port_meet++;
      if (frame_info[0].path == frame_info[1].path) hit_same_path_meet++;
      if (frame_info[0].stream == frame_info[1].stream &&
          frame_info[0].kind[1] == frame_info[1].kind[1]) begin
        hit_same_stream_meet++;
      end
    end
  endfunction

  function automatic void random_events();
    int          meeting;
    event_kind_e kind;
    meeting = 0;
    if (now - last_commit >= 2 && chance(commit_rate)) drive_commit(pick_stream(), pick_amount());
    if (chance(rare_rate)) begin
      drive_protocol(pick_stream());
      meeting++;
    end
    if (chance(rare_rate)) begin
      drive_reclaim(pick_stream(), pick_amount());
      meeting++;
    end
    if (chance(rare_rate)) begin
      kind = event_kind_e'(urand(0, 4));
      drive_drop(pick_stream(), kind, pick_drop_count(kind));
      meeting++;
    end
    if (chance(rare_rate)) begin
      drive_unrec(pick_stream());
      meeting++;
    end
    if (now - last_decrease >= 16 && chance(decrease_rate)) begin
      drive_decrease(pick_path());
      meeting++;
    end
    if (meeting > 1) hit_event_meet++;
  endfunction

  function automatic int pick_counter();
    int region;
    region = urand(0, 9);
    if (chance(hot_rate)) begin
      if (region < 6)
        return stream_id(urand(0, (Streams > 2) ? 1 : 0), urand(0, NumStreamStats - 1));
      if (region < 9) return path_id(urand(0, (Paths > 2) ? 1 : 0), urand(0, NumPathStats - 1));
    end
    if (region < 6) return stream_id(urand(0, Streams - 1), urand(0, NumStreamStats - 1));
    if (region < 9) return path_id(urand(0, Paths - 1), urand(0, NumPathStats - 1));
    return port_id(urand(0, Ports - 1), urand(0, NumPortStats - 1));
  endfunction

  // ========================================================================
  // Cycle step, at the falling edge
  // ========================================================================

  // Outputs of the cycle are checked, then its inputs are driven and
  // counted in the model. Reads take their bounds after this cycle's counts.
  task automatic step_begin();
    @(negedge clk);
    now++;
    check_response();
    clear_inputs();
    age_model();
  endtask

  task automatic step_random();
    step_begin();
    if (traffic_on && rst_n) begin
      random_events();
      random_ports();
      if (read_allowed() && chance(read_rate)) issue_read(pick_counter());
    end else if (rst_n) begin
      // Frames end even when new traffic stops
      for (int port = 0; port < Ports; port++) begin
        if (frame_open[port]) drive_beat(port, EgressKeepW, 1'b0);
      end
    end
  endtask

  task automatic run_random(int count_cycles);
    traffic_on = 1'b1;
    repeat (count_cycles) step_random();
  endtask

  // Frames close, the unit must go idle, then every counter is read
  task automatic quiet_and_sweep(bit sweep_all);
    traffic_on = 1'b0;
    while (frame_open[0] || frame_open[Ports-1]) step_random();
    repeat (SpecLag) step_random();
    settle();
    check_idle();
    if (sweep_all) begin
      for (int id = 0; id < Counters; id++) begin
        repeat (ReadGap - 1) step_random();
        step_begin();
        issue_read(id);
      end
    end else begin
      repeat (64) begin
        repeat (ReadGap - 1) step_random();
        step_begin();
        issue_read(pick_counter());
      end
    end
    repeat (ReadLatency + 1) step_random();
    check_idle();
  endtask

  // Registered counts and spills reach their RAMs within a few cycles
  task automatic settle();
    int left;
    left = 8;
    while (active && left > 0) begin
      step_random();
      left--;
    end
  endtask

  function automatic void check_idle();
    checks++;
    if (active) fail("active_o high with nothing to do");
  endfunction

  // ========================================================================
  // Activity and RAM enables, on the free-running clock
  // ========================================================================

  logic ram_enable;

  assign ram_enable = u_dut.u_ingest_bank.ram_rd_en || u_dut.u_ingest_bank.ram_wr_en ||
      u_dut.u_depart_bank.ram_rd_en || u_dut.u_depart_bank.ram_wr_en ||
      u_dut.u_path_bank.ram_rd_en || u_dut.u_path_bank.ram_wr_en ||
      u_dut.u_spill_bank.ram_rd_en || u_dut.u_spill_bank.ram_wr_en ||
      u_dut.u_drop_count.ram_rd_en || u_dut.u_drop_count.ram_wr_en ||
      u_dut.u_unrec_count.ram_rd_en || u_dut.u_unrec_count.ram_wr_en ||
      u_dut.u_reclaim_count.ram_rd_en || u_dut.u_reclaim_count.ram_wr_en ||
      u_dut.u_protocol_count.ram_rd_en || u_dut.u_protocol_count.ram_wr_en ||
      u_dut.u_decrease_count.ram_rd_en || u_dut.u_decrease_count.ram_wr_en;

  always @(posedge clk) begin
    if (rst_n && !active && ram_enable) fail("RAM enabled while active_o is low");
  end

  always @(posedge clk) begin
    if (longint'(u_dut.u_ingest_bank.wait_seen[0]) > wait_max)
      wait_max = u_dut.u_ingest_bank.wait_seen[0];
    for (int source = 0; source < Ports; source++) begin
      if (longint'(u_dut.u_depart_bank.wait_seen[source]) > wait_max)
        wait_max = u_dut.u_depart_bank.wait_seen[source];
      if (longint'(u_dut.u_path_bank.wait_seen[source]) > wait_max)
        wait_max = u_dut.u_path_bank.wait_seen[source];
    end
    if (rst_n && u_dut.spill_valid) hit_spill++;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, Watchdog);
    $finish;
  end

  // ========================================================================
  // Reset
  // ========================================================================

  // Reset falls between edges, so a count in flight is lost with the
  // counters. The model clears with it.
  task automatic apply_reset(bit read_first);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    clear_model();
    pending.delete();
    reset_sources();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    now++;
    check_response();
    clear_inputs();
    age_model();
    if (read_first) begin
      issue_read(pick_counter());
      hit_reset_read++;
    end
  endtask

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic set_random_knobs();
    commit_rate     = 30;
    frame_rate      = 35;
    beat_rate       = 80;
    rare_rate       = 8;
    decrease_rate   = 30;
    read_rate       = 25;
    hot_rate        = 30;
    one_beat_rate   = 30;
    long_rate       = 2;
    abort_rate      = 10;
    max_amount_rate = 10;
  endtask

  task automatic set_stress_knobs();
    commit_rate     = 100;
    frame_rate      = 100;
    beat_rate       = 100;
    rare_rate       = 60;
    decrease_rate   = 100;
    read_rate       = 100;
    hot_rate        = 50;
    one_beat_rate   = 60;
    long_rate       = 0;
    abort_rate      = 20;
    max_amount_rate = 20;
  endtask

  task automatic test_random();
    set_random_knobs();
    for (int round = 0; round < 4; round++) begin
      run_random(cycles / 4);
      quiet_and_sweep(round == 3);
    end
  endtask

  task automatic test_stress();
    set_stress_knobs();
    for (int round = 0; round < 4; round++) begin
      run_random(cycles / 4);
      quiet_and_sweep(round == 3);
    end
  endtask

  // Counts that meet in one cycle on one word or one counter, and updates
  // of one word in back-to-back cycles
  task automatic test_meet();
    int stream;
    int path;
    set_random_knobs();
    traffic_on = 1'b0;
    for (int round = 0; round < 300; round++) begin
      stream = urand(0, Streams - 1);
      path   = urand(0, Paths - 1);

      // Both ports end one-beat frames of one stream row and one path, and
      // every other source counts the same stream
      step_begin();
      for (int port = 0; port < Ports; port++) begin
        start_frame(port, 1, frame_kind_e'(urand(0, 3)), stream, path);
        drive_beat(port, urand(1, EgressKeepW), chance(30));
      end
      hit_port_meet++;
      hit_same_path_meet++;
      if (frame_info[0].kind[1] == frame_info[1].kind[1]) hit_same_stream_meet++;
      drive_drop(stream, EvDropOldest, 1);
      drive_unrec(stream);
      drive_reclaim(stream, MaxAmount);
      drive_protocol(stream);
      drive_commit(stream, MaxAmount);
      drive_decrease(path);
      hit_max_amount += 3;
      hit_event_meet++;
      if (read_allowed() && chance(50)) issue_read(stream_id(stream, urand(0, NumStreamStats - 1)));

      // Back-to-back updates of the same words from other sources
      step_begin();
      drive_unrec(stream);
      if (Paths > 1) drive_decrease(path ^ 1);
      hit_back_to_back++;
      step_begin();
      drive_drop(stream, EvDropWrite, MaxDropCount);
      step_begin();
      start_frame(0, 1, KindData, stream, path);
      drive_beat(0, EgressKeepW, 1'b0);
      drive_commit(stream, 1);
      if (read_allowed()) issue_read(path_id(path, urand(0, 1)));
      step_begin();
      start_frame(1, 1, KindRetx, stream, path);
      drive_beat(1, EgressKeepW, 1'b1);
      hit_back_to_back++;
      if (read_allowed()) issue_read(stream_id(stream, urand(2, 3)));
      step_begin();
      if (read_allowed()) issue_read(path_id(path, urand(0, 1)));
      repeat (urand(
          11, 16
      )) begin
        step_begin();
        if (read_allowed() && chance(40)) issue_read(pick_counter());
      end
    end
    quiet_and_sweep(1'b1);
  endtask

  // The worst bursts of the event sources, all at once and beyond any
  // spacing: drop-oldest on 64 streams in 64 cycles, write errors with
  // their packet counts, a loss map of 256 unrecoverable packets, a
  // protocol error and an early reclaim every cycle, and a decrease on every
  // path in consecutive cycles. Reads of event counters every 3 cycles
  // take as many cycles from the merge as they can.
  task automatic test_burst();
    int          loss_stream;
    int          protocol_stream;
    int          burst_cycles;
    event_kind_e kind;
    set_stress_knobs();
    traffic_on   = 1'b0;
    burst_cycles = 1200;
    for (int round = 0; round < 4; round++) begin
      loss_stream     = urand(0, Streams - 1);
      protocol_stream = urand(0, Streams - 1);
      for (int cycle = 0; cycle < burst_cycles; cycle++) begin
        step_begin();
        if (cycle < 64) begin
          drive_drop((cycle + round) % Streams, EvDropOldest, 1);
        end else if (cycle < 64 + 300) begin
          kind = chance(50) ? EvDropWrite : EvDropWriteStop;
          drive_drop(urand(0, Streams - 1), kind, pick_drop_count(kind));
        end else if (chance(30)) begin
          drive_drop(pick_stream(), EvDropOldest, 1);
        end
        if (cycle >= 8 && cycle < 8 + 256) drive_unrec(loss_stream);
        else if (chance(20)) drive_unrec(pick_stream());
        drive_protocol(protocol_stream);
        protocol_stream = (protocol_stream + 1 + 2 * (cycle % 3)) % Streams;
        drive_reclaim(urand(0, Streams - 1), chance(50) ? MaxAmount : pick_amount());
        if (cycle >= 16 && cycle < 16 + Paths) drive_decrease(cycle - 16);
        else if (cycle >= 200 && cycle < 200 + 4 * Paths) drive_decrease((cycle / 4) % Paths);
        random_ports();
        if (read_allowed()) begin
          if (chance(80)) issue_read(stream_id(urand(0, Streams - 1), urand(6, 9)));
          else issue_read(path_id(urand(0, Paths - 1), StatPathRateDecreases));
        end
        hit_event_meet++;
        if (u_dut.event_busy) hit_burst++;
      end
      quiet_and_sweep(round == 3);
    end
  endtask

  task automatic test_reset();
    set_random_knobs();
    for (int round = 0; round < 6; round++) begin
      run_random(urand(200, 3000));
      apply_reset(1'b1);
      repeat (ReadLatency) step_random();
      quiet_and_sweep(round == 5);
      run_random(500);
      quiet_and_sweep(1'b0);
    end
  endtask

  // Counters preset near 2^64 through the RAM arrays and valid flags
  task automatic test_wrap();
`ifdef JSN_SRAM_MACROS
    fail("the presets need the flop arrays");
`else
    longint unsigned start;
    int              stream;
    int              path;
    set_random_knobs();
    hot_rate   = 100;
    traffic_on = 1'b0;
    repeat (4) step_random();
    start = 64'hFFFF_FFFF_FFFF_FC00;
    for (stream = 0; stream < ((Streams > 2) ? 2 : 1); stream++) begin
      for (int row = 0; row < 2; row++) begin
        u_dut.u_depart_bank.u_ram.g_flop.memory[2*stream+row] = {start, start};
        u_dut.u_depart_bank.word_valid_q[2*stream+row] = 1'b1;
        for (int counter = 2 + 2 * row; counter < 4 + 2 * row; counter++) begin
          model_now[stream_id(stream, counter)]   = start;
          model_spec[stream_id(stream, counter)]  = start;
          model_bound[stream_id(stream, counter)] = start;
        end
        for (int counter = 6 + 2 * row; counter < 8 + 2 * row; counter++) begin
          model_now[stream_id(stream, counter)]   = start;
          model_spec[stream_id(stream, counter)]  = start;
          model_bound[stream_id(stream, counter)] = start;
        end
      end
      u_dut.u_ingest_bank.u_ram.g_flop.memory[stream] = {start, start};
      u_dut.u_ingest_bank.word_valid_q[stream] = 1'b1;
      u_dut.u_drop_count.u_ram.g_flop.memory[stream] = start;
      u_dut.u_drop_count.word_valid_q[stream] = 1'b1;
      u_dut.u_unrec_count.u_ram.g_flop.memory[stream] = start;
      u_dut.u_unrec_count.word_valid_q[stream] = 1'b1;
      u_dut.u_reclaim_count.u_ram.g_flop.memory[stream] = start;
      u_dut.u_reclaim_count.word_valid_q[stream] = 1'b1;
      u_dut.u_protocol_count.u_ram.g_flop.memory[stream] = start;
      u_dut.u_protocol_count.word_valid_q[stream] = 1'b1;
      for (int counter = 0; counter < 2; counter++) begin
        model_now[stream_id(stream, counter)]   = start;
        model_spec[stream_id(stream, counter)]  = start;
        model_bound[stream_id(stream, counter)] = start;
      end
    end
    for (path = 0; path < ((Paths > 2) ? 2 : 1); path++) begin
      u_dut.u_path_bank.u_ram.g_flop.memory[path] = {start, start};
      u_dut.u_path_bank.word_valid_q[path] = 1'b1;
      for (int counter = 0; counter < 2; counter++) begin
        model_now[path_id(path, counter)]   = start;
        model_spec[path_id(path, counter)]  = start;
        model_bound[path_id(path, counter)] = start;
      end
    end
    for (int round = 0; round < 4; round++) begin
      run_random(cycles / 4);
      quiet_and_sweep(round == 3);
    end
    for (int id = 0; id < PortBase; id++) begin
      bit preset;
      preset = (id >= PathBase) ? ((id - PathBase) / NumPathStats < 2 &&
                                         (id - PathBase) % NumPathStats < 2) :
                                        ((id - StreamBase) / NumStreamStats < 2);
      if (preset && model_now[id] < start) begin
        hit_wrap++;
      end
    end
`endif
  endtask

  // ========================================================================
  // Main
  // ========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("BOUND=%d", bound_lag)) bound_lag = u_dut.MaxWait + 1;
    void'($urandom(seed));
    test_name            = {test_name, (Streams == 128) ? "" : "-small"};

    errors               = 0;
    checks               = 0;
    exact_checks         = 0;
    window_reads         = 0;
    wait_max             = 0;
    hit_spill            = 0;
    hit_drop_count       = 0;
    hit_burst            = 0;
    hit_port_meet        = 0;
    hit_same_path_meet   = 0;
    hit_same_stream_meet = 0;
    hit_event_meet       = 0;
    hit_back_to_back     = 0;
    hit_one_beat         = 0;
    hit_abort            = 0;
    hit_max_amount       = 0;
    hit_reset_read       = 0;
    hit_busy_read        = 0;
    hit_wrap             = 0;
    now                  = 0;

    // A falling edge, so the asynchronous reset acts before the first clock
    rst_n                = 1'b1;
    #1;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    clear_inputs();
    clear_model();
    reset_sources();
    repeat (3) @(negedge clk);
    #1;
    apply_reset(test_name.substr(0, 4) == "reset");

    unique case (test_name)
      "random", "random-small": test_random();
      "stress", "stress-small": test_stress();
      "meet", "meet-small": test_meet();
      "reset", "reset-small": test_reset();
      "wrap", "wrap-small": test_wrap();
      "burst", "burst-small": test_burst();
      default: fail("unknown test");
    endcase

    $display("%s: %0d checks, %0d exact reads, %0d reads within the window, longest queue wait %0d",
             test_name, checks, exact_checks, window_reads, wait_max);
    $display("%s: counts spilled by a read %0d, drops of several packets %0d, burst cycles %0d",
             test_name, hit_spill, hit_drop_count, hit_burst);
    $display("%s: meets %0d (path %0d, stream row %0d), event meets %0d, back-to-back %0d",
             test_name, hit_port_meet, hit_same_path_meet, hit_same_stream_meet, hit_event_meet,
             hit_back_to_back);
    $display(
        "%s: one-beat %0d, aborts %0d, near-maximum amounts %0d, reads after reset %0d, reads while busy %0d, wraps %0d",
        test_name, hit_one_beat, hit_abort, hit_max_amount, hit_reset_read, hit_busy_read,
        hit_wrap);
    // Cases every run must reach
    if (hit_port_meet == 0 || hit_same_path_meet == 0 || hit_event_meet == 0) begin
      fail("no counts met in one cycle");
    end
    if (hit_one_beat == 0 || hit_abort == 0 || hit_max_amount == 0) begin
      fail("no one-beat frame, abort or near-maximum amount");
    end
    if (hit_busy_read == 0 || window_reads == 0 || exact_checks == 0) begin
      fail("no read under traffic or after a quiet period");
    end
    if (test_name.substr(0, 4) == "reset" && hit_reset_read == 0) fail("no read after reset");
    if (test_name.substr(0, 3) == "wrap" && hit_wrap == 0) fail("no counter wrapped");
    if (test_name.substr(0, 3) == "meet" && hit_back_to_back == 0) fail("no back-to-back update");
    if (hit_drop_count == 0) fail("no drop of several packets");
    if (test_name.substr(0, 4) == "burst" && hit_burst == 0) fail("no burst");
    if (test_name.substr(0, 4) == "burst" && hit_spill == 0) fail("no count met a read of its RAM");
    if (errors == 0 && checks == 0) fail("nothing checked");
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
