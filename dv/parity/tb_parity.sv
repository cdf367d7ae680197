// ==========================================================================
// tb_parity.sv : unit testbench of the parity accumulator
// ==========================================================================

module tb_parity;
  import jsn_pkg::*;
  import jsn_parity_pkg::*;

`ifdef TB_SMALL
  localparam jsn_cfg_t Cfg = JsnCfgSmall;
`else
  localparam jsn_cfg_t Cfg = JsnCfgFull;
`endif
  localparam int NumCtx = Cfg.num_parity_ctx;
  localparam int MaxGroups = 512;
  localparam int WatchdogCycles = 3_000_000;
  localparam int BeatBytesEgress = EgressDataW / 8;

  // Frame length mixes
  localparam int LengthMixed = 0;
  localparam int LengthFull = 1;

  // ========================================================================
  // Design under test
  // ========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       acc_valid;
  logic                       acc_ready;
  parity_acc_t                acc;
  logic                       clear_valid;
  logic                       clear_ready;
  logic           [ CtxW-1:0] clear_ctx;
  logic                       rd_req_valid;
  logic                       rd_req_ready;
  parity_rd_req_t             rd_req;
  logic                       rd_beat_valid;
  logic                       rd_beat_ready;
  egress_beat_t               rd_beat;
  logic           [CsumW-1:0] row_csum;
  logic           [ LenW-1:0] row_length;
  logic                       dut_clk;
  logic                       dut_active;
  bit                         ungated;

  // The encoder runs on a gated clock, enabled by its own activity as in
  // the framer. +UNGATED keeps the gate open in every cycle.
  initial ungated = $test$plusargs("UNGATED");

  jsn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (dut_active || ungated),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  jsn_parity #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (dut_clk),
      .rst_n          (rst_n),
      .acc_valid_i    (acc_valid),
      .acc_ready_o    (acc_ready),
      .acc_i          (acc),
      .clear_valid_i  (clear_valid),
      .clear_ready_o  (clear_ready),
      .clear_ctx_i    (clear_ctx),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o      (rd_beat),
      .row_csum_o     (row_csum),
      .row_length_o   (row_length),
      .active_o       (dut_active)
  );

  // ========================================================================
  // Clock and watchdog
  // ========================================================================

  int cycle;
  int acc_cycles;

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    cycle = 0;
    acc_cycles = 0;
  end
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (acc_valid) acc_cycles <= acc_cycles + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_parity: watchdog after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // ========================================================================
  // Activity on the free-running clock
  // ========================================================================

  // Checked on the testbench clock, because the unit's own assertions see
  // no edge while its gate is closed
  int                    active_cycles;
  int                    clocked_cycles;
  int                    inactive_faults;
  logic [ParityRows-1:0] bank_enabled;
  logic                  ram_enabled;

  for (genvar row = 0; row < ParityRows; row++) begin : g_bank
    assign bank_enabled[row] = u_dut.g_store[row].even_en || u_dut.g_store[row].odd_en;
  end

  assign ram_enabled = u_dut.meta_en || (|bank_enabled);

  initial begin
    active_cycles   = 0;
    clocked_cycles  = 0;
    inactive_faults = 0;
  end

  /* verilator lint_off SYNCASYNCNET */  // counted only out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      clocked_cycles <= clocked_cycles + 1;
      if (dut_active) active_cycles <= active_cycles + 1;
      if (!dut_active && (acc_valid || clear_valid || rd_req_valid || ram_enabled
                          || (rd_beat_valid && rd_beat_ready))) begin
        inactive_faults <= inactive_faults + 1;
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // ========================================================================
  // Group records and dump
  // ========================================================================

  int fd;
  int errors;
  int group_count;
  int group_ctx       [MaxGroups];
  int group_k         [MaxGroups];
  int group_r         [MaxGroups];
  int group_n         [MaxGroups];
  int group_next      [MaxGroups];
  int group_mix       [MaxGroups];
  int group_length    [MaxGroups];
  int open_groups     [        $];
  int closed_groups   [        $];
  bit ctx_free        [   NumCtx];
  bit stop;
  bit driver_done;
  int acc_beats;
  int stall_cycles;
  int rd_stall_cycles;
  int rows_read;
  int groups_done;

  task automatic error(input string text);
    $display("ERROR %s", text);
    errors++;
  endtask

  function automatic int free_count();
    int count = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) count += int'(ctx_free[ctx]);
    return count;
  endfunction

  function automatic int pick_free_ctx();
    int choices[$];
    for (int ctx = 0; ctx < NumCtx; ctx++) if (ctx_free[ctx]) choices.push_back(ctx);
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  function automatic int pick_length(input int mix);
    int draw;
    if (mix == LengthFull) return MaxPayload;
    draw = $urandom_range(0, 9);
    if (draw < 3) return MaxPayload;
    if (draw < 6) return $urandom_range(1, MaxPayload);
    if (draw < 8) return $urandom_range(1, 64);
    return $urandom_range(1, 1024);
  endfunction

  function automatic logic [EgressDataW-1:0] random_word();
    logic [EgressDataW-1:0] word;
    for (int part = 0; part < EgressDataW / 32; part++) word[32*part+:32] = $urandom;
    return word;
  endfunction

  // ========================================================================
  // Accumulate side
  // ========================================================================

  // Inputs change at the falling edge, and ready is sampled just after
  task automatic drive_acc(input parity_acc_t beat);
    acc_valid = 1'b1;
    acc = beat;
    #1;
    while (!acc_ready && !stop) begin
      stall_cycles++;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    acc_beats++;
    acc_valid = 1'b0;
  endtask

  task automatic clear_context(input logic [CtxW-1:0] ctx);
    clear_valid = 1'b1;
    clear_ctx   = ctx;
    #1;
    while (!clear_ready && !stop) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    clear_valid = 1'b0;
  endtask

  task automatic open_group(input int ctx, input int k, input int r, input int n, input int mix);
    int gid = group_count;
    group_count++;
    if (group_count > MaxGroups) $fatal(1, "tb_parity: more than %0d groups", MaxGroups);
    ctx_free[ctx]   = 1'b0;
    group_ctx[gid]  = ctx;
    group_k[gid]    = k;
    group_r[gid]    = r;
    group_n[gid]    = n;
    group_next[gid] = 0;
    group_mix[gid]  = mix;
    group_length[gid] = 0;
    clear_context(CtxW'(ctx));
    $fdisplay(fd, "G %0d %0d %0d %0d %0d", gid, ctx, k, r, n);
    open_groups.push_back(gid);
  endtask

  task automatic open_random_group();
    int k = $urandom_range(1, 32);
    int n = ($urandom_range(0, 2) == 0) ? $urandom_range(1, k) : k;
    open_group(pick_free_ctx(), k, $urandom_range(1, ParityRows), n, LengthMixed);
  endtask

  // Metadata block, then the payload beats. Bytes outside keep are random.
  task automatic send_frame(input int gid);
    int                            index = group_next[gid];
    int                            length = pick_length(group_mix[gid]);
    int                            beats = (length + BeatBytesEgress - 1) / BeatBytesEgress;
    logic        [ParityMetaW-1:0] meta;
    parity_acc_t                   beat;

    meta = ParityMetaW'(random_word());
    $fdisplay(fd, "F %0d %0d %0d %032x", gid, index, length, meta);
    if (length > group_length[gid]) group_length[gid] = length;
    beat                       = '0;
    beat.ctx                   = CtxW'(group_ctx[gid]);
    beat.kind                  = ParityMeta;
    beat.index                 = GroupIndexW'(index);
    beat.k                     = KW'(group_k[gid]);
    beat.r                     = RW'(group_r[gid]);
    beat.data                  = random_word();
    beat.data[ParityMetaW-1:0] = meta;
    beat.keep                  = $urandom;
    drive_acc(beat);

    for (int offset = 0; offset < beats && !stop; offset++) begin
      int bytes = length - offset * BeatBytesEgress;
      beat.kind = ParityPayload;
      beat.beat = ParityBeatW'(offset);
      beat.last = (offset == beats - 1);
      beat.data = random_word();
      beat.keep = '1;
      if (bytes < BeatBytesEgress) beat.keep = EgressKeepW'((64'd1 << bytes) - 1);
      $fdisplay(fd, "P %0d %0d %0d %064x", gid, index, offset, beat.data);
      drive_acc(beat);
    end
    group_next[gid]++;
  endtask

  // Frames of the open groups interleave, one whole frame at a time
  task automatic drive_groups(input int count, input int max_open, input int gap_percent);
    int started = 0;
    while ((started < count || open_groups.size() > 0) && !stop) begin
      int pick;
      int gid;
      while (started < count && open_groups.size() < max_open && free_count() > 0 && !stop) begin
        open_random_group();
        started++;
      end
      if (open_groups.size() == 0) begin
        @(negedge clk);
        continue;
      end
      pick = $urandom_range(0, open_groups.size() - 1);
      gid  = open_groups[pick];
      send_frame(gid);
      if (group_next[gid] == group_n[gid]) begin
        open_groups.delete(pick);
        closed_groups.push_back(gid);
      end
      if ($urandom_range(0, 99) < gap_percent) repeat ($urandom_range(1, 4)) @(negedge clk);
    end
  endtask

  // ========================================================================
  // Readout side
  // ========================================================================

  task automatic read_row(input int gid, input logic [CtxW-1:0] ctx, input int row,
                          input int ready_percent, output int beats);
    logic [CsumW-1:0] csum;
    logic [ LenW-1:0] length;
    bit               done = 0;

    beats = 0;
    rd_req_valid = 1'b1;
    rd_req.ctx = ctx;
    rd_req.row = ParityRowW'(row);
    #1;
    while (!rd_req_ready && !stop) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    rd_req_valid = 1'b0;
    csum = row_csum;
    length = row_length;
    $fdisplay(fd, "R %0d %0d %0d %04x", gid, row, length, csum);

    while (!done && !stop) begin
      rd_beat_ready = ($urandom_range(0, 99) < ready_percent);
      #1;
      if (rd_beat_valid && !rd_beat_ready) rd_stall_cycles++;
      if (rd_beat_valid && rd_beat_ready) begin
        $fdisplay(fd, "B %0d %0d %08x %0d %064x", gid, row, rd_beat.keep, rd_beat.last,
                  rd_beat.data);
        if (row_csum != csum || row_length != length)
          error("row checksum or length changed in readout");
        if (rd_beat.aborted) error("readout beat marked aborted");
        beats++;
        done = rd_beat.last;
      end
      @(negedge clk);
    end
    rd_beat_ready = 1'b0;
    rows_read++;
  endtask

  task automatic read_groups();
    while (!stop) begin
      int gid;
      int rows[$];
      int beats;
      int ready_percent;
      if (closed_groups.size() == 0) begin
        if (driver_done) break;
        @(negedge clk);
        continue;
      end
      gid = closed_groups.pop_front();
      for (int row = 0; row < group_r[gid]; row++) rows.push_back(row);
      rows.shuffle();
      foreach (rows[position]) begin
        ready_percent = (position % 3 == 0) ? 100 : $urandom_range(20, 90);
        read_row(gid, CtxW'(group_ctx[gid]), rows[position], ready_percent, beats);
        if (!stop && beats != 1 + (group_length[gid] + BeatBytesEgress - 1) / BeatBytesEgress) begin
          error($sformatf(
                "group %0d row %0d: %0d beats for length %0d",
                gid,
                rows[position],
                beats,
                group_length[gid]
                ));
        end
      end
      if (stop) break;
      $fdisplay(fd, "E %0d", gid);
      ctx_free[group_ctx[gid]] = 1'b1;
      groups_done++;
    end
  endtask

  task automatic run_phase(input int count, input int max_open, input int gap_percent);
    driver_done = 1'b0;
    fork
      begin
        drive_groups(count, max_open, gap_percent);
        driver_done = 1'b1;
      end
      read_groups();
    join
  endtask

  // ========================================================================
  // Test sequence
  // ========================================================================

  initial begin
    string path;
    int    seed;
    int    beats;
    int    stale_ctx;
    bit    reset_in_frame;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DUMP=%s", path)) path = "parity.txt";
    void'($urandom(seed));
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "tb_parity: cannot open %s", path);

    errors = 0;
    group_count = 0;
    acc_beats = 0;
    stall_cycles = 0;
    rd_stall_cycles = 0;
    rows_read = 0;
    groups_done = 0;
    stop = 1'b0;
    for (int ctx = 0; ctx < NumCtx; ctx++) ctx_free[ctx] = 1'b1;

    rst_n = 1'b0;
    acc_valid = 1'b0;
    acc = '0;
    clear_valid = 1'b0;
    clear_ctx = '0;
    rd_req_valid = 1'b0;
    rd_req = '0;
    rd_beat_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Two full groups with r 4 and 8,192-byte frames in adjacent contexts
    driver_done = 1'b0;
    fork
      begin
        open_group(NumCtx - 2, 32, 4, 32, LengthFull);
        open_group(NumCtx - 1, 32, 4, 32, LengthFull);
        for (int index = 0; index < 32; index++) begin
          send_frame(open_groups[0]);
          send_frame(open_groups[1]);
        end
        closed_groups.push_back(open_groups[0]);
        closed_groups.push_back(open_groups[1]);
        open_groups.delete();
        driver_done = 1'b1;
      end
      read_groups();
    join
    $display("phase adjacent: %0d groups read", groups_done);

    // Random groups, back to back and with gaps
    run_phase(24, 6, 0);
    run_phase(16, 4, 20);
    $display("phase random: %0d groups read", groups_done);

    // Reset while groups are open and a frame is passing
    stale_ctx = -1;
    reset_in_frame = 1'b0;
    driver_done = 1'b0;
    fork
      begin
        drive_groups(8, 6, 0);
        driver_done = 1'b1;
      end
      read_groups();
      begin
        repeat ($urandom_range(1500, 4000)) @(negedge clk);
        reset_in_frame = acc_valid;
        if (open_groups.size() > 0) stale_ctx = group_ctx[open_groups[0]];
        stop  = 1'b1;
        rst_n = 1'b0;
      end
    join
    acc_valid = 1'b0;
    clear_valid = 1'b0;
    rd_req_valid = 1'b0;
    rd_beat_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    open_groups.delete();
    closed_groups.delete();
    for (int ctx = 0; ctx < NumCtx; ctx++) ctx_free[ctx] = 1'b1;
    $display("cover reset_in_frame %0d", reset_in_frame);
    if (!reset_in_frame || stale_ctx < 0) error("reset did not hit an open group in a frame");

    // A context written before the reset reads back empty
    if (stale_ctx >= 0) begin
      $fdisplay(fd, "Z %0d", stale_ctx);
      read_row(-1, CtxW'(stale_ctx), 0, 100, beats);
      if (beats != 1) error($sformatf("empty context gave %0d beats", beats));
    end

    // Contexts reused over stale RAM contents
    run_phase(24, 8, 5);
    $display("phase after reset: %0d groups read", groups_done);

    $display("throughput: %0d beats taken in %0d cycles with valid, %0d stall cycles", acc_beats,
             acc_cycles, stall_cycles);
    $display("cover readout_backpressure %0d", rd_stall_cycles);
    if (stall_cycles != 0 || acc_beats != acc_cycles) begin
      error($sformatf("%0d accumulate stall cycles", stall_cycles));
    end
    if (rd_stall_cycles == 0) error("readout never saw backpressure");

    // Every group is read out, so the gate must be closed
    repeat (8) @(negedge clk);
    repeat (16) begin
      if (dut_active) error("unit active after every group was read out");
      @(negedge clk);
    end
    if (ungated) $display("cover clock_enabled %0d of %0d cycles, gate held open", active_cycles,
                          clocked_cycles);
    else $display("cover clock_enabled %0d of %0d cycles", active_cycles, clocked_cycles);
    if (inactive_faults != 0) begin
      error($sformatf("%0d cycles with a request or RAM enable while inactive", inactive_faults));
    end
    $fdisplay(fd, "S %0d %0d", groups_done, rows_read);
    $fclose(fd);
    if (errors == 0) $display("PASS tb_parity");
    else $display("FAIL tb_parity: %0d errors", errors);
    $finish;
  end

endmodule
