// ==========================================================================
// tb_pathrate.sv : path rate controller unit testbench
// ==========================================================================

module tb_pathrate;

  import jsn_pkg::*;
  import jsn_tlm_rate_pkg::*;

`ifdef TB_CFG_SMALL
  localparam jsn_cfg_t Cfg = JsnCfgSmall;
`else
  localparam jsn_cfg_t Cfg = JsnCfgFull;
`endif
  localparam int Paths = Cfg.num_paths;
  localparam int Ports = Cfg.num_ports;
  localparam int LawLatency = 3;
  localparam int ReportGap = 16;
  localparam int RefreshLag = 2 * Paths + 8;
  localparam longint unsigned RateOne = 64'h0100_0000;

  // ========================================================================
  // Settings and results
  // ========================================================================

  string                               test_name;
  int unsigned                         seed;
  int unsigned                         cycles;
  int unsigned                         errors;
  int unsigned                         checks;

  // Cases reached, counted from the model
  int unsigned                         hit_decrease;
  int unsigned                         hit_increase;
  int unsigned                         hit_held;
  int unsigned                         hit_floor;
  int unsigned                         hit_ceiling;
  int unsigned                         hit_inverted;
  int unsigned                         hit_law_off;
  int unsigned                         hit_rate_race;

  // ========================================================================
  // Design under test
  // ========================================================================

  logic                                clk;
  logic                                rst_n;
  time_t                               time_now;
  longint                              now;
  logic                                cfg_wr_valid;
  cfg_write_t                          cfg_wr;
  logic                                sample_valid;
  rate_sample_t                        sample;
  logic         [Paths-1:0][PortW-1:0] path_port;
  logic         [Paths-1:0][TokenW-1:0] path_tokens;
  logic         [Paths-1:0][ LenW-1:0] retx_tokens;
  logic         [Paths-1:0][RateW-1:0] path_rate;
  logic         [Paths-1:0][     31:0] path_srtt;
  count_pulse_t                        count;
  logic                                dut_active;
  logic                                stat_decrease_valid;
  logic         [PathW-1:0]            stat_decrease_path;
  logic                                dut_clk;
  logic                                charge_valid;
  path_debit_t                         charge;
  logic                                retx_charge_valid;
  path_debit_t                         retx_charge;
  logic                                retx_claim_valid;
  path_debit_t                         retx_claim;
  logic         [Ports-1:0]            retx_release;
  logic         [Ports-1:0]            depart_valid;
  depart_t                             depart           [Ports];

  // The unit runs on a clock gated by its own activity. TB_UNGATED gives
  // it the free clock.
`ifdef TB_UNGATED
  assign dut_clk = clk;
`else
  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (dut_active),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );
`endif

  jsn_pathrate #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (dut_clk),
      .rst_n                (rst_n),
      .time_i               (time_now),
      .cfg_wr_valid_i     (cfg_wr_valid),
      .cfg_wr_i           (cfg_wr),
      .charge_valid_i     (charge_valid),
      .charge_i           (charge),
      .retx_charge_valid_i(retx_charge_valid),
      .retx_charge_i      (retx_charge),
      .retx_claim_valid_i (retx_claim_valid),
      .retx_claim_i       (retx_claim),
      .retx_release_i     (retx_release),
      .depart_valid_i     (depart_valid),
      .depart_i           (depart),
      .rate_sample_valid_i(sample_valid),
      .rate_sample_i      (sample),
      .path_port_o        (path_port),
      .path_tokens_o      (path_tokens),
      .retx_tokens_o      (retx_tokens),
      .path_rate_o        (path_rate),
      .path_srtt_o        (path_srtt),
      .count_o              (count),
      .active_o             (dut_active),
      .stat_decrease_valid_o(stat_decrease_valid),
      .stat_decrease_path_o (stat_decrease_path)
  );

  // A second instance on the free clock takes the same inputs. Ports,
  // rates, SRTTs, counts and statistics must match it in every cycle. The
  // token outputs are left out, because the refresh scan stops while the
  // gate is closed and resumes at another bucket.
  logic         [Paths-1:0][PortW-1:0] twin_path_port;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [Paths-1:0][ LenW-1:0] twin_path_tokens;
  logic         [Paths-1:0][ LenW-1:0] twin_retx_tokens;
  logic                                twin_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [Paths-1:0][RateW-1:0] twin_path_rate;
  logic         [Paths-1:0][     31:0] twin_path_srtt;
  count_pulse_t                        twin_count;
  logic                                twin_decrease_valid;
  logic         [PathW-1:0]            twin_decrease_path;

  jsn_pathrate #(
      .Cfg(Cfg)
  ) u_twin (
      .clk                  (clk),
      .rst_n                (rst_n),
      .time_i               (time_now),
      .cfg_wr_valid_i       (cfg_wr_valid),
      .cfg_wr_i             (cfg_wr),
      .charge_valid_i       (charge_valid),
      .charge_i             (charge),
      .retx_charge_valid_i  (retx_charge_valid),
      .retx_charge_i        (retx_charge),
      .retx_claim_valid_i   (retx_claim_valid),
      .retx_claim_i         (retx_claim),
      .retx_release_i       (retx_release),
      .depart_valid_i       (depart_valid),
      .depart_i             (depart),
      .rate_sample_valid_i  (sample_valid),
      .rate_sample_i        (sample),
      .path_port_o          (twin_path_port),
      .path_tokens_o        (twin_path_tokens),
      .retx_tokens_o        (twin_retx_tokens),
      .path_rate_o          (twin_path_rate),
      .path_srtt_o          (twin_path_srtt),
      .count_o              (twin_count),
      .active_o             (twin_active),
      .stat_decrease_valid_o(twin_decrease_valid),
      .stat_decrease_path_o (twin_decrease_path)
  );

  // ========================================================================
  // Reference state
  // ========================================================================

  rate_path_t  model           [Paths];
  longint      model_decreases;
  longint      dut_decreases;
  int          decrease_paths  [    $];
  longint      gate_cycles;
  longint      gate_open_cycles;
  int unsigned take_time;

  // Checks due: the rates and SRTTs at a cycle, the decrease count at another
  longint      rate_check_at   [    $];
  longint      count_check_at  [    $];
  longint      count_expected  [    $];

  // Sample in flight, for the race count
  longint      flight_cycle;
  int          flight_path;

  function automatic void fail(string reason);
    errors++;
    if (errors <= 20) $display("FAIL %s: %s (cycle %0d)", test_name, reason, now);
  endfunction

  function automatic int unsigned urand(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int unsigned later(int unsigned delta);
    take_time += delta;
    return take_time;
  endfunction

  function automatic int unsigned rand_word();
    return $urandom;
  endfunction

  // ========================================================================
  // Clock, time and counters
  // ========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    now <= now + 1;
    time_now.tod <= time_now.tod + 64'd16;
    time_now.cycle <= time_now.cycle + 1;
    time_now.tick <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (count[CntRateDecrease]) dut_decreases <= dut_decreases + 1;
      if ((count & ~(count_pulse_t'(1) << CntRateDecrease)) != '0)
        fail("count other than RATE_DECREASE");
    end
  end

  // Statistics pulse of each decrease, with the path the model decreased
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat_decrease_valid !== count[CntRateDecrease]) begin
        fail($sformatf("decrease statistics pulse %0d beside counter pulse %0d",
                       stat_decrease_valid, count[CntRateDecrease]));
      end
      if (stat_decrease_valid) begin
        checks++;
        if (decrease_paths.size() == 0) begin
          fail($sformatf("decrease statistics pulse for path %0d not expected",
                         stat_decrease_path));
        end else if (int'(stat_decrease_path) != decrease_paths[0]) begin
          fail($sformatf("decrease statistics for path %0d, model path %0d", stat_decrease_path,
                         decrease_paths[0]));
          void'(decrease_paths.pop_front());
        end else begin
          void'(decrease_paths.pop_front());
        end
      end
    end
  end

  // Activity, sampled on the free clock so that a closed gate is seen
  always @(posedge clk) begin
    if (rst_n) begin
      gate_cycles <= gate_cycles + 1;
      if (dut_active) gate_open_cycles <= gate_open_cycles + 1;
      if ((sample_valid || cfg_wr_valid) && !dut_active) begin
        fail("input valid while the unit is inactive");
      end
      if (path_port !== twin_path_port || path_rate !== twin_path_rate ||
          path_srtt !== twin_path_srtt || count !== twin_count ||
          stat_decrease_valid !== twin_decrease_valid ||
          (stat_decrease_valid && stat_decrease_path !== twin_decrease_path)) begin
        fail("outputs differ from the instance on the free clock");
      end
    end
  end

  // ========================================================================
  // Checks
  // ========================================================================

  function automatic void compare_paths();
    for (int path = 0; path < Paths; path++) begin
      checks++;
      if (path_rate[path] !== model[path].rate_now) begin
        fail($sformatf(
             "path %0d RATE_NOW 0x%08h, model 0x%08h", path, path_rate[path], model[path].rate_now
             ));
      end
      if (path_srtt[path] !== model[path].srtt) begin
        fail($sformatf("path %0d SRTT %0d, model %0d", path, path_srtt[path], model[path].srtt));
      end
    end
  endfunction

  // Runs at a falling edge, before that cycle's inputs are applied
  function automatic void run_checks();
    while (rate_check_at.size() != 0 && rate_check_at[0] <= now) begin
      void'(rate_check_at.pop_front());
      compare_paths();
    end
    while (count_check_at.size() != 0 && count_check_at[0] <= now) begin
      longint expected;
      void'(count_check_at.pop_front());
      expected = count_expected.pop_front();
      checks++;
      if (dut_decreases != expected) begin
        fail($sformatf("RATE_DECREASE count %0d, model %0d", dut_decreases, expected));
      end
    end
  endfunction

  // ========================================================================
  // Model updates and case counts
  // ========================================================================

  function automatic void model_write(int path, int unsigned offset, int unsigned data);
    if (path >= Paths) return;
    if (offset == RatePathRate && flight_path == path && now - flight_cycle < LawLatency) begin
      hit_rate_race++;
    end
    rate_write(model[path], offset, data);
  endfunction

  function automatic void model_sample(int path, int unsigned loss, int unsigned rtt,
                                       int unsigned take);
    rate_path_t previous;
    bit decreased;
    if (path >= Paths) return;
    previous = model[path];
    rate_sample(model[path], loss, rtt, take, decreased);
    if (decreased) begin
      model_decreases++;
      decrease_paths.push_back(path);
    end

    if (previous.shift_n == 0) hit_law_off++;
    else if (model[path].last_change != take || !model[path].changed) hit_held++;
    else if (previous.changed && previous.last_change == take) hit_held++;
    else begin
      if (decreased) hit_decrease++;
      else hit_increase++;
      if (previous.floor_rate > previous.ceiling) hit_inverted++;
      else if (model[path].rate_now == previous.floor_rate && decreased) hit_floor++;
      else if (model[path].rate_now == previous.ceiling && !decreased) hit_ceiling++;
    end
  endfunction

  // ========================================================================
  // Driver
  // ========================================================================

  // Tests queue one record per cycle, and one process drives them, applies
  // them to the model and runs the checks that are due. A write in the cycle
  // of a sample is ordered after the sample, as the datasheet gives it.
  typedef struct {
    bit          do_sample;
    int          path;
    int unsigned loss;
    int unsigned rtt;
    int unsigned take;
    bit          do_write;
    int          write_path;
    int unsigned offset;
    int unsigned data;
    bit          do_reset;
  } stimulus_t;

  stimulus_t stimuli    [$];
  int        reset_hold;

  always @(negedge clk) begin
    stimulus_t next;
    next = '{default: 0};
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) begin
        rst_n <= 1'b1;
        model_decreases = dut_decreases;
        rate_check_at.push_back(now + 1);
      end
    end else begin
      run_checks();
      if (stimuli.size() != 0) next = stimuli.pop_front();
    end
    sample_valid <= next.do_sample;
    cfg_wr_valid <= next.do_write;
    if (next.do_sample) begin
      sample.path          <= PathW'(next.path);
      sample.loss_fraction <= 16'(next.loss);
      sample.rtt           <= next.rtt;
      sample.take_time     <= next.take;
      model_sample(next.path, next.loss, next.rtt, next.take);
      rate_check_at.push_back(now + LawLatency);
      count_check_at.push_back(now + LawLatency + 1);
      count_expected.push_back(model_decreases);
      flight_cycle = now;
      flight_path  = next.path;
    end
    if (next.do_write) begin
      cfg_wr.addr <= RegPathBase + ApbAddrW'(next.write_path * PathBlockBytes)
                   + ApbAddrW'(next.offset);
      cfg_wr.data <= next.data;
      model_write(next.write_path, next.offset, next.data);
    end
    if (next.do_reset) begin
      rst_n <= 1'b0;
      reset_hold = 3;
      for (int path = 0; path < Paths; path++) rate_reset(model[path]);
      rate_check_at.delete();
      count_check_at.delete();
      count_expected.delete();
      decrease_paths.delete();
      flight_cycle = -100;
      flight_path  = -1;
    end
  end

  function automatic void cycle(bit do_sample, int path, int unsigned loss, int unsigned rtt,
                                int unsigned take, bit do_write, int write_path,
                                int unsigned offset, int unsigned data);
    stimuli.push_back('{do_sample, path, loss, rtt, take, do_write, write_path, offset, data, 0});
  endfunction

  function automatic void idle(int length);
    repeat (length) cycle(0, 0, 0, 0, 0, 0, 0, 0, 0);
  endfunction

  function automatic void write(int path, int unsigned offset, int unsigned data);
    cycle(0, 0, 0, 0, 0, 1, path, offset, data);
  endfunction

  function automatic void reset_unit();
    stimuli.push_back('{default: 0, do_reset: 1});
    idle(4);
  endfunction

  // A sample followed by the idle cycles of the report rate
  function automatic void send(int path, int unsigned loss, int unsigned rtt, int unsigned take);
    cycle(1, path, loss, rtt, take, 0, 0, 0, 0);
    idle(ReportGap - 1);
  endfunction

  function automatic void setup_path(int path, int unsigned rate, int unsigned floor_rate,
                                     int unsigned ceiling, int unsigned loss_limit,
                                     int unsigned rtt_limit, int unsigned step,
                                     int unsigned shift_n, int unsigned gain_g);
    write(path, RatePathFloor, floor_rate);
    write(path, RatePathCeiling, ceiling);
    write(path, RatePathLoss, loss_limit);
    write(path, RatePathRtt, rtt_limit);
    write(path, RatePathStep, step);
    write(path, RatePathShift, (gain_g << 8) | shift_n);
    write(path, RatePathRate, rate);
  endfunction

  task automatic drain();
    wait (stimuli.size() == 0);
    @(negedge clk);
  endtask

  // ========================================================================
  // Directed tests
  // ========================================================================

  // Loss above, at and below the limit
  task automatic test_loss();
    setup_path(3, 32'h0400_0000, 32'h0010_0000, 32'h1000_0000, 32'h1000, 0, 32'h0020_0000, 2, 3);
    take_time = 1000;
    send(3, 32'h1001, 400, later(10000));
    send(3, 32'h1000, 400, later(10000));
    send(3, 32'h0FFF, 400, later(10000));
    send(3, 32'hFFFF, 400, later(10000));
    send(3, 32'h0000, 400, later(10000));
    write(3, RatePathLoss, 32'hFFFF);
    send(3, 32'hFFFF, 400, later(10000));
    write(3, RatePathLoss, 32'h1_0000);
    send(3, 32'h0001, 400, later(10000));
    send(0, 32'h0001, 400, later(10000));
  endtask

  // SRTT rising through RTT_LIMIT, then the limit turned off
  task automatic test_rtt();
    setup_path(5, 32'h0800_0000, 32'h0010_0000, 32'h2000_0000, 32'hFFFF, 2000, 32'h0040_0000, 3, 1);
    take_time = 50000;
    for (int rtt = 500; rtt <= 4500; rtt += 500) send(5, 0, rtt, later(20000));
    write(5, RatePathRtt, 0);
    send(5, 0, 4500, later(20000));
    write(5, RatePathRtt, 3000);
    write(5, RatePathShift, 32'h0003);
    send(5, 0, 3000, later(20000));
    send(5, 0, 3001, later(20000));
    send(5, 0, 2999, later(20000));
  endtask

  // Hold-off against the new SRTT, a path never changed, and a wrapping clock
  task automatic test_holdoff();
    setup_path(7, 32'h0400_0000, 0, 32'hFFFF_FFFF, 32'h8000, 0, 32'h0010_0000, 4, 0);
    send(7, 0, 1000, 5);
    send(7, 0, 1000, 5 + 999);
    send(7, 0, 1000, 5 + 1000);
    send(7, 0, 3000, 5 + 1000 + 2000);
    send(7, 0, 1500, 5 + 1000 + 2000);
    send(7, 0, 1999, 5 + 1000 + 2000);
    write(7, RatePathRate, 32'h0300_0000);
    send(7, 32'hFFFF, 1000, 5 + 1000 + 2500);
    send(7, 32'hFFFF, 1000, 32'hFFFF_FF00);
    send(7, 32'hFFFF, 1000, 32'h0000_0100);
    send(7, 32'hFFFF, 1000, 32'h0000_02E7);
    send(7, 32'hFFFF, 1000, 32'h0000_02E8);
    send(7, 0, 32'hFFFF_FFFF, 32'h0001_0000);
    send(7, 0, 32'hFFFF_FFFF, 32'hFFFF_0000);

    // RATE write on a path never changed: still not held
    setup_path(8, 32'h0400_0000, 0, 32'hFFFF_FFFF, 32'h8000, 0, 32'h0010_0000, 4, 0);
    send(8, 0, 5000, 100);
  endtask

  // Decreases down to the floor, and a rate too small to fall
  task automatic test_floor();
    setup_path(2, 32'h0100_0000, 32'h0030_0000, 32'h1000_0000, 0, 0, 0, 1, 0);
    take_time = 0;
    repeat (4) send(2, 1, 100, later(1000));
    write(2, RatePathFloor, 0);
    write(2, RatePathRate, 1);
    send(2, 1, 100, later(1000));
    write(2, RatePathRate, 3);
    send(2, 1, 100, later(1000));
    send(2, 1, 100, later(1000));
    write(2, RatePathShift, 15);
    write(2, RatePathRate, 32'hFFFF_FFFF);
    write(2, RatePathCeiling, 32'hFFFF_FFFF);
    send(2, 1, 100, later(1000));
    write(2, RatePathRate, 0);
    send(2, 1, 100, later(1000));
  endtask

  // Increases up to the ceiling, saturation and a rate above the ceiling
  task automatic test_ceiling();
    setup_path(9, 32'h0800_0000, 0, 32'h0A00_0000, 32'hFFFF, 0, 32'h0080_0000, 2, 0);
    take_time = 0;
    repeat (6) send(9, 0, 100, later(1000));
    write(9, RatePathCeiling, 32'hFFFF_FFFF);
    write(9, RatePathStep, 32'hF000_0000);
    write(9, RatePathRate, 32'h2000_0000);
    send(9, 0, 100, later(1000));
    send(9, 0, 100, later(1000));
    write(9, RatePathCeiling, 32'h8000_0000);
    write(9, RatePathRate, 32'h2000_0000);
    send(9, 0, 100, later(1000));
    write(9, RatePathRate, 32'hF000_0000);
    write(9, RatePathCeiling, 32'h1000_0000);
    write(9, RatePathLoss, 0);
    send(9, 1, 100, later(1000));
    write(9, RatePathCeiling, 0);
    send(9, 0, 100, later(1000));
  endtask

  // Ceiling below the floor
  task automatic test_inverted();
    setup_path(11, 32'h0600_0000, 32'h0800_0000, 32'h0400_0000, 32'h0100, 0, 32'h0010_0000, 1, 0);
    take_time = 0;
    send(11, 0, 100, later(1000));
    write(11, RatePathRate, 32'h0100_0000);
    send(11, 32'h0200, 100, later(1000));
    write(11, RatePathRate, 32'h0900_0000);
    send(11, 0, 100, later(1000));
    send(11, 32'h0200, 100, later(1000));
  endtask

  // n of 0: SRTT follows, rate and hold-off state stay
  task automatic test_noshift();
    setup_path(13, 32'h0500_0000, 0, 32'hFFFF_FFFF, 0, 100, 32'h0010_0000, 0, 2);
    take_time = 0;
    send(13, 32'hFFFF, 1000, later(10));
    send(13, 32'hFFFF, 2000, later(10));
    send(13, 0, 300, later(10));
    write(13, RatePathShift, 32'h0201);
    send(13, 32'hFFFF, 300, later(10));
    send(13, 32'hFFFF, 300, later(10));
    write(13, RatePathShift, 32'h0200);
    send(13, 32'hFFFF, 300, later(100000));
  endtask

  // Gains 0, 1 and 8 with both signs of the difference
  localparam int unsigned GainSamples[6] = '{700, 2300, 1, 0, 32'hFFFF_FFFF, 500};

  task automatic test_gain();
    setup_path(17, 32'h0500_0000, 0, 32'hFFFF_FFFF, 32'hFFFF, 0, 0, 1, 0);
    take_time = 0;
    foreach (GainSamples[i]) send(17, 0, GainSamples[i], later(100000));
    write(17, RatePathShift, 32'h0101);
    send(17, 0, 1001, later(100000));
    send(17, 0, 1000, later(100000));
    send(17, 0, 0, later(100000));
    write(17, RatePathShift, 32'h0801);
    for (int i = 0; i < 6; i++) send(17, 0, (i % 2 == 0) ? 5000 : 255, later(100000));
    send(17, 0, 32'hFFFF_FFFF, later(100000));
    send(17, 0, 0, later(100000));

    // First sample of a path takes the sample whatever the gain
    setup_path(18, 32'h0500_0000, 0, 32'hFFFF_FFFF, 32'hFFFF, 0, 0, 1, 8);
    send(18, 0, 12345, later(100000));
    send(18, 0, 12345 + 256, later(100000));
    send(18, 0, 12345 - 1, later(100000));
  endtask

  // RATE writes between samples and around a sample in flight
  task automatic test_ratewrite();
    setup_path(20, 32'h0400_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 32'h0010_0000, 2, 0);
    take_time = 0;
    send(20, 32'h2000, 100, later(10000));
    write(20, RatePathRate, 32'h0200_0000);
    idle(3);
    send(20, 0, 100, later(10000));
    write(20, RatePathRate, 32'h0700_0000);
    send(20, 32'h2000, 100, later(10000));

    // Write offsets -2 to +4 cycles from the sample
    for (int offset = -2; offset <= 4; offset++) begin
      for (int slow = 0; slow < 2; slow++) begin
        int unsigned value;
        value = 32'h0300_0000 + offset * 32'h0001_0000 + slow;
        void'(later(10000));
        if (offset < 0) begin
          write(20, RatePathRate, value);
          idle(-offset - 1);
          cycle(1, 20, slow ? 32'h2000 : 0, 100, take_time, 0, 0, 0, 0);
          idle(ReportGap);
        end else begin
          for (int i = 0; i <= ReportGap; i++) begin
            cycle(i == 0, 20, slow ? 32'h2000 : 0, 100, take_time, i == offset, 20, RatePathRate,
                  value);
          end
        end
        send(20, 0, 100, later(10000));
      end
    end

    // Writes to another path and to other registers of the path in flight
    setup_path(21, 32'h0400_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 32'h0010_0000, 2, 0);
    for (int offset = 0; offset <= 3; offset++) begin
      void'(later(10000));
      for (int i = 0; i <= ReportGap; i++) begin
        cycle(i == 0, 20, 32'h2000, 100, take_time, i == offset, 21, RatePathRate,
              32'h0500_0000 + offset);
      end
      void'(later(10000));
      for (int i = 0; i <= ReportGap; i++) begin
        cycle(i == 0, 21, 0, 100, take_time, i == offset, 21,
              (offset % 2 == 0) ? RatePathStep : RatePathCeiling, 32'h0300_0000 + offset);
      end
      void'(later(10000));
      for (int i = 0; i <= ReportGap; i++) begin
        cycle(i == 0, 21, 32'h2000, 100, take_time, i == offset, 21,
              (offset % 2 == 0) ? RatePathShift : RatePathLoss, 32'h0000_3003);
      end
    end

    // Registers that the law ignores
    write(20, RatePathRateNow, 32'h1234_5678);
    write(20, RatePathSrtt, 32'h1234_5678);
    write(20, 32'h30, 32'h1234_5678);
    write(20, 32'h00, 32'h1);
    write(20, 32'h08, 32'h1000);
    write(20, 32'h0C, 32'h8000);
    send(20, 0, 100, later(10000));
  endtask

  // Two samples of one path closer than the report rate allows
  task automatic test_spacing();
    setup_path(22, 32'h0400_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 32'h0010_0000, 2, 1);
    take_time = 0;
    for (int gap = LawLatency; gap <= LawLatency + 2; gap++) begin
      cycle(1, 22, 32'h2000, 100, later(10000), 0, 0, 0, 0);
      idle(gap - 1);
      cycle(1, 22, 0, 900, later(10000), 0, 0, 0, 0);
      idle(ReportGap);
    end
  endtask

  // Bucket refill follows RATE_NOW, and the retransmit share follows it
  task automatic check_tokens(int path, int unsigned path_before, int unsigned retx_before,
                              longint window, longint unsigned rate_old, longint unsigned rate_new);
    longint unsigned fraction;
    longint expected;
    longint margin;
    fraction = 64'h8000;
    expected = longint'((rate_new * window) >> 24);
    margin   = longint'((((rate_old > rate_new) ? rate_old : rate_new) * RefreshLag) >> 24) + 2;
    checks++;
    if (longint'(path_tokens[path]) - longint'(path_before) > expected + margin ||
        longint'(path_tokens[path]) - longint'(path_before) < expected - margin) begin
      fail($sformatf(
           "path %0d refilled %0d bytes in %0d cycles, expected %0d +/- %0d",
           path,
           longint'(path_tokens[path]) - longint'(path_before),
           window,
           expected,
           margin
           ));
    end
    expected = longint'((((rate_new * fraction) >> 16) * window) >> 24);
    margin   = margin / 2 + 2;
    checks++;
    if (longint'(retx_tokens[path]) - longint'(retx_before) > expected + margin ||
        longint'(retx_tokens[path]) - longint'(retx_before) < expected - margin) begin
      fail($sformatf(
           "path %0d share refilled %0d bytes in %0d cycles, expected %0d +/- %0d",
           path,
           longint'(retx_tokens[path]) - longint'(retx_before),
           window,
           expected,
           margin
           ));
    end
  endtask

  task automatic test_bucket();
    int unsigned path_before;
    int unsigned retx_before;
    longint unsigned rate_before;
    localparam int Window = 1000;
    localparam int Path = Paths - 1;
    write(Path, 32'h08, 32'h0010_0000);
    write(Path, 32'h0C, 32'h8000);
    setup_path(Path, 32'h0100_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 32'h0180_0000, 1, 0);
    path_before = 0;
    retx_before = 0;
    idle(Window - 1);
    drain();
    check_tokens(Path, path_before, retx_before, Window, RateOne, model[Path].rate_now);

    // Halved by the law
    drain();
    rate_before = model[Path].rate_now;
    cycle(1, Path, 32'h2000, 100, 1000, 0, 0, 0, 0);
    idle(LawLatency);
    drain();
    path_before = path_tokens[Path];
    retx_before = retx_tokens[Path];
    idle(Window - 1);
    drain();
    check_tokens(Path, path_before, retx_before, Window, rate_before, model[Path].rate_now);

    // Raised by STEP
    drain();
    rate_before = model[Path].rate_now;
    cycle(1, Path, 0, 100, 100000, 0, 0, 0, 0);
    idle(LawLatency);
    drain();
    path_before = path_tokens[Path];
    retx_before = retx_tokens[Path];
    idle(Window - 1);
    drain();
    check_tokens(Path, path_before, retx_before, Window, rate_before, model[Path].rate_now);
  endtask

  // Buckets that fill, and a share at a zero rate, let the gate close. A
  // rate written while it is closed refills from the write on.
  task automatic test_idle();
    localparam int Depth = 256;
    localparam int Window = 1000;
    int unsigned path_before;
    int unsigned retx_before;
    longint open_before;
    write(0, 32'h08, Depth);
    write(0, 32'h0C, 32'h8000);
    setup_path(0, 32'h0100_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 0, 0, 0);
    write(1, 32'h08, Depth);
    setup_path(1, 32'h0200_0000, 0, 32'hFFFF_FFFF, 32'h1000, 0, 0, 0, 0);
    write(2, 32'h08, Depth);
    write(2, 32'h0C, 32'h8000);
    idle(2000);
    drain();
    checks++;
    if (dut_active) fail("gate still open with every bucket full or at a zero rate");
    if (path_tokens[0] != Depth || retx_tokens[0] != Depth || path_tokens[1] != Depth)
      fail($sformatf("tokens %0d %0d %0d once full, depth %0d", path_tokens[0], retx_tokens[0],
                     path_tokens[1], Depth));
    if (retx_tokens[1] != 0 || path_tokens[2] != 0)
      fail($sformatf("buckets at a zero rate hold %0d and %0d tokens", retx_tokens[1],
                     path_tokens[2]));
    open_before = gate_open_cycles;
    idle(Window);
    drain();
    checks++;
    if (gate_open_cycles != open_before)
      fail($sformatf("gate open for %0d idle cycles", gate_open_cycles - open_before));

    // Path 2 gets a rate after a long closed period
    path_before = path_tokens[2];
    retx_before = retx_tokens[2];
    write(2, RatePathRate, 32'h0020_0000);
    idle(Window - 1);
    drain();
    check_tokens(2, path_before, retx_before, Window, 32'h0020_0000, 32'h0020_0000);
  endtask

  // ========================================================================
  // Frames on a path held by its bucket
  // ========================================================================

  // A stand-in for the pacer, the retransmit scheduler and the port sends
  // data frames, retransmissions and probes on one path. Data frames are
  // picked when the tokens cover the reservations and a maximum frame, and
  // charged at their departure. A retransmission or probe is checked against
  // the tokens less the reservations and against the share, claimed at the
  // check, answered up to grant_delay cycles later and departs later still.
  // One answer in ten grants nothing and releases the claim. A monitor
  // bucket of the path's RATE and DEPTH takes every departure.
  // The reduced build has four paths and does not run these cases
  localparam int TrafficPath = (Paths > 5) ? 5 : Paths - 1;
  localparam int TrafficPort = 1;
  localparam int MaxFrame = 1500;
  localparam int ProbeFrame = 66;

  typedef struct {
    longint due;
    int     bytes;
    int     charge;
    bit     retx;
    bit     probe;
  } wire_frame_t;

  typedef struct {
    longint at;
    int     bytes;
    int     length;
    int     reserve;
    bit     retx;
    bit     probe;
  } grant_t;

  typedef struct {
    longint at;
    int     bytes;
  } release_t;

  bit          traffic_on;
  int          grant_delay_max;
  int          loss_percent;
  real         monitor_rate;
  real         monitor_depth;
  real         monitor_level;
  real         monitor_low;
  longint      port_free_at;
  int          reserved;
  int          retx_pending;
  bit          retx_flight;
  int          same_cycle_hold;
  wire_frame_t wire_q       [$];
  grant_t      grant_q      [$];
  release_t    release_q    [$];
  int          data_charge_q[$];
  int          data_frames;
  int          retx_frames;
  int          probe_frames;
  int          retx_raced;
  int          retx_released;
  bit          claim_at_answer;

  function automatic int free_tokens();
    return int'(path_tokens[TrafficPath]) - reserved - same_cycle_hold;
  endfunction

  function automatic void monitor_depart(int bytes);
    monitor_level -= real'(bytes);
    if (monitor_level < monitor_low) monitor_low = monitor_level;
  endfunction

  function automatic void wire_insert(wire_frame_t frame);
    int position;
    position = 0;
    while (position < wire_q.size() && wire_q[position].due <= frame.due) position++;
    wire_q.insert(position, frame);
  endfunction

  always @(negedge clk) begin
    charge_valid      <= 1'b0;
    retx_charge_valid <= 1'b0;
    retx_claim_valid  <= 1'b0;
    retx_release      <= '0;
    depart_valid      <= '0;
    if (traffic_on && rst_n) begin
      same_cycle_hold = 0;
      monitor_level   = (monitor_level + monitor_rate > monitor_depth) ? monitor_depth
                      : monitor_level + monitor_rate;

      // Reservations end 8 cycles after their charge is sent
      while (release_q.size() != 0 && release_q[0].at <= now) begin
        reserved -= release_q[0].bytes;
        void'(release_q.pop_front());
      end

      // Departures, one frame at a time on the port
      if (wire_q.size() != 0 && wire_q[0].due <= now && now >= port_free_at) begin
        wire_frame_t frame;
        depart_t     item;
        frame = wire_q.pop_front();
        item = '0;
        item.port = PortW'(TrafficPort);
        item.kind = frame.probe ? KindProbe : (frame.retx ? KindRetx : KindData);
        item.path = PathW'(TrafficPath);
        item.bytes = LenW'(frame.bytes);
        depart[TrafficPort] <= item;
        depart_valid[TrafficPort] <= 1'b1;
        monitor_depart(frame.bytes);
        port_free_at = now + longint'((frame.bytes + 31) / 32);
        if (frame.retx || frame.probe) begin
          retx_flight = 1'b0;
        end else begin
          data_charge_q.push_back(frame.charge);
          if (urand(0, 99) < loss_percent) retx_pending++;
        end
      end

      // Data charges, one per cycle
      if (data_charge_q.size() != 0) begin
        int bytes;
        bytes = data_charge_q.pop_front();
        charge_valid <= 1'b1;
        charge.path  <= PathW'(TrafficPath);
        charge.bytes <= LenW'(bytes);
        release_q.push_back('{now + 8, bytes});
      end

      // Answers: data frames learn their length, retransmissions and probes
      // are charged to the share, or release their claim
      while (grant_q.size() != 0 && grant_q[0].at <= now) begin
        grant_t      grant;
        wire_frame_t frame;
        grant = grant_q.pop_front();
        if ((grant.retx || grant.probe) && !claim_at_answer && urand(0, 9) == 0) begin
          retx_release[TrafficPort] <= 1'b1;
          retx_flight = 1'b0;
          retx_released++;
          if (grant.retx) retx_pending++;
        end else begin
          if (grant.retx || grant.probe) begin
            retx_charge_valid <= 1'b1;
            retx_charge.path  <= PathW'(TrafficPath);
            retx_charge.bytes <= LenW'(grant.bytes);
            if (claim_at_answer) begin
              retx_claim_valid <= 1'b1;
              retx_claim.path  <= PathW'(TrafficPath);
              retx_claim.bytes <= LenW'(grant.bytes);
            end
          end else begin
            reserved += grant.length - grant.reserve;
          end
          frame = '{now + longint'(urand(20, 150)), grant.length, grant.length, grant.retx,
                    grant.probe};
          wire_insert(frame);
        end
      end

      // Retransmit selection, one frame on the port at a time, claimed at
      // the check
      if (!retx_flight && (retx_pending != 0 || urand(0, 999) < 2)) begin
        bit probe;
        int bytes;
        probe = (retx_pending == 0);
        bytes = probe ? ProbeFrame : MaxFrame;
        if (free_tokens() >= bytes && int'(retx_tokens[TrafficPath]) >= bytes) begin
          int delay;
          retx_flight = 1'b1;
          if (probe) probe_frames++;
          else begin
            retx_pending--;
            retx_frames++;
          end
          if (!claim_at_answer) begin
            retx_claim_valid <= 1'b1;
            retx_claim.path  <= PathW'(TrafficPath);
            retx_claim.bytes <= LenW'(bytes);
            same_cycle_hold += bytes;
          end
          delay = urand(1, grant_delay_max);
          if (delay > 1) retx_raced++;
          grant_q.push_back('{now + longint'(delay), bytes, bytes, 0, !probe, probe});
        end
      end

      // Data picks every other cycle
      if (now[0] && free_tokens() >= MaxFrame) begin
        reserved += MaxFrame;
        grant_q.push_back('{now + longint'(urand(8, 40)), 0,
                        (urand(0, 1) == 0) ? MaxFrame : urand(200, MaxFrame), MaxFrame, 0, 0});
        data_frames++;
      end
    end
  end

  task automatic test_charge(int unsigned length, int grant_delay);
    write(TrafficPath, 32'h00, TrafficPort);
    write(TrafficPath, 32'h08, 3000);
    write(TrafficPath, 32'h0C, 32'h8000);
    setup_path(TrafficPath, 32'h0200_0000, 0, 32'hFFFF_FFFF, 32'hFFFF, 0, 0, 0, 0);

    // The bucket fills first, so the monitor starts from the same level
    idle(2000);
    drain();
    monitor_rate    = 2.0;
    monitor_depth   = 3000.0;
    monitor_level   = 3000.0;
    monitor_low     = 3000.0;
    port_free_at    = 0;
    reserved        = 0;
    retx_pending    = 0;
    retx_flight     = 1'b0;
    grant_delay_max = grant_delay;
    loss_percent    = 10;
    traffic_on      = 1'b1;
    idle(length);
    drain();
    traffic_on = 1'b0;
    idle(1000);
    drain();
    checks++;
    $display("INFO %s: %0d data frames, %0d retransmissions, %0d probes, %0d answered 2 or more cycles after their check, %0d released",
             test_name, data_frames, retx_frames, probe_frames, retx_raced, retx_released);
    $display("INFO %s: monitor bucket low point %.1f bytes, excess over DEPTH + RATE x W %.1f bytes",
             test_name, monitor_low, (monitor_low < 0.0) ? -monitor_low : 0.0);
    if (data_frames < 100 || retx_frames < 10 || probe_frames < 3) fail("too few frames of a kind");
    // One cycle of the path rate is allowed for a charge that waits behind another
    if (monitor_low < -monitor_rate) begin
      fail($sformatf("path %0d exceeded DEPTH + RATE x W by %.1f bytes", TrafficPath, -monitor_low));
    end
  endtask

  // ========================================================================
  // Random traffic
  // ========================================================================

  function automatic int unsigned rand_rate();
    case (urand(
        0, 9
    ))
      0:       return 0;
      1:       return 32'hFFFF_FFFF;
      2:       return rand_word();
      3:       return urand(0, 16);
      default: return urand(32'h0008_0000, 32'h1000_0000);
    endcase
  endfunction

  function automatic int unsigned rand_offset();
    case (urand(
        0, 19
    ))
      0, 1, 2, 3, 4: return RatePathRate;
      5, 6:          return RatePathFloor;
      7, 8:          return RatePathCeiling;
      9, 10:         return RatePathLoss;
      11, 12:        return RatePathRtt;
      13, 14:        return RatePathStep;
      15, 16:        return RatePathShift;
      17:            return 32'h08;
      18:            return RatePathRateNow;
      default:       return RatePathSrtt;
    endcase
  endfunction

  function automatic int unsigned rand_data(int unsigned offset);
    case (offset)
      RatePathLoss:  return (urand(0, 9) == 0) ? rand_word() : urand(0, 32'h4000);
      RatePathRtt:   return (urand(0, 1) == 0) ? 0 : urand(200, 6000);
      RatePathStep:  return (urand(0, 9) == 0) ? rand_word() : urand(0, 32'h0040_0000);
      RatePathShift: return (urand(0, 8) << 8) | ((urand(0, 7) == 0) ? 0 : urand(1, 15));
      32'h08:        return urand(0, 32'h0010_0000);
      default:       return rand_rate();
    endcase
  endfunction

  function automatic void test_random(int unsigned length, bit wrap);
    int active[4];
    int gap;
    int last_path;
    int unsigned rtt_base;
    for (int i = 0; i < 4; i++) active[i] = urand(0, Paths - 1);
    for (int path = 0; path < Paths; path++) begin
      setup_path(path, rand_rate(), urand(0, 32'h0100_0000), rand_rate() | 32'h0100_0000, urand(
                 0, 32'h2000), (urand(0, 1) == 0) ? 0 : urand(500, 4000), urand(0, 32'h0040_0000),
                 urand(0, 15), urand(0, 8));
    end
    take_time = wrap ? 32'hFFFF_0000 : urand(0, 100000);
    rtt_base = 1000;
    gap = 0;
    last_path = 0;
    repeat (length) begin
      bit do_sample;
      bit do_write;
      int path;
      int write_path;
      int unsigned offset;
      int unsigned loss;
      int unsigned rtt;
      do_sample = gap <= 0 && urand(0, 3) == 0;
      do_write = urand(0, 9) == 0;
      path = (urand(0, 4) == 0) ? urand(0, Paths - 1) : active[urand(0, 3)];
`ifdef TB_CFG_SMALL
      if (urand(0, 9) == 0) path = urand(Paths, 31);
`endif
      write_path = (urand(0, 2) == 0) ? urand(0, Paths - 1) : active[urand(0, 3)];
      if (do_write && urand(0, 2) == 0) write_path = last_path;
      offset = rand_offset();
      loss   = (urand(0, 3) == 0) ? urand(0, 32'hFFFF) : urand(0, 32'h2400);
      if (urand(0, 49) == 0) rtt_base = urand(100, 5000);
      rtt = (urand(0, 19) == 0) ? rand_word() : rtt_base + urand(0, rtt_base);
      if (do_sample) begin
        take_time += urand(0, 2500);
        gap = ReportGap;
        last_path = path;
      end
      gap--;
      cycle(do_sample, path, loss, rtt, take_time, do_write, write_path, offset, rand_data(offset));
    end
    idle(ReportGap);
  endfunction

  function automatic void test_reset();
    test_random(3000, 0);
    for (int offset = 0; offset < LawLatency; offset++) begin
      cycle(1, 1, 32'hFFFF, 500, later(5000), 1, 1, RatePathRate, 32'h1111_0000);
      idle(offset);
      reset_unit();
      test_random(1500, 0);
    end
  endfunction

  // ========================================================================
  // Sequencer
  // ========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    errors       = 0;
    checks       = 0;
    gate_cycles      = 0;
    gate_open_cycles = 0;
    now          = 0;
    time_now     = '0;
    rst_n        = 1'b0;
    sample_valid = 1'b0;
    sample       = '0;
    cfg_wr_valid = 1'b0;
    cfg_wr       = '0;
    reset_hold   = 0;
    traffic_on   = 1'b0;
    charge_valid = 1'b0;
    charge       = '0;
    retx_charge_valid = 1'b0;
    retx_charge  = '0;
    retx_claim_valid = 1'b0;
    retx_claim   = '0;
    retx_release = '0;
    retx_released = 0;
    // Claims sent with the answer instead of at the check show what the
    // claim prevents (not a CI run)
    claim_at_answer = $test$plusargs("CLAIM_AT_ANSWER");
    depart_valid = '0;
    for (int port_index = 0; port_index < Ports; port_index++) depart[port_index] = '0;
    data_frames  = 0;
    retx_frames  = 0;
    probe_frames = 0;
    retx_raced   = 0;
    reset_unit();

    case (test_name)
      "loss":      test_loss();
      "rtt":       test_rtt();
      "holdoff":   test_holdoff();
      "floor":     test_floor();
      "ceiling":   test_ceiling();
      "inverted":  test_inverted();
      "noshift":   test_noshift();
      "gain":      test_gain();
      "ratewrite": test_ratewrite();
      "spacing":   test_spacing();
      "bucket":    test_bucket();
      "idle":      test_idle();
      "reset":     test_reset();
      "random":    test_random(cycles, 0);
      "wrap":      test_random(cycles, 1);
      "charge":    test_charge(cycles, 1);
      "charge_late": test_charge(cycles, 60);
      default:     fail("unknown test");
    endcase

    idle(LawLatency + 2);
    drain();
    compare_paths();
    if (rate_check_at.size() != 0 || count_check_at.size() != 0) fail("checks left over");
    if (decrease_paths.size() != 0)
      fail($sformatf("%0d decrease statistics pulses missing", decrease_paths.size()));
    $display("INFO %s: gate open in %0d of %0d cycles", test_name, gate_open_cycles, gate_cycles);

    $display(
        "INFO %s: %0d checks, cases: decrease %0d increase %0d held %0d floor %0d ceiling %0d inverted %0d law-off %0d rate-race %0d",
        test_name, checks, hit_decrease, hit_increase, hit_held, hit_floor, hit_ceiling,
        hit_inverted, hit_law_off, hit_rate_race);
    if (test_name == "random" || test_name == "wrap") begin
      if (hit_decrease == 0 || hit_increase == 0 || hit_held == 0 || hit_floor == 0 ||
          hit_ceiling == 0 || hit_inverted == 0 || hit_law_off == 0 || hit_rate_race == 0) begin
        fail("a case of the rate law was not reached");
      end
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    wait (now > longint'(cycles) + 200000);
    fail("watchdog");
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
