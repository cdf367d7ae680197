// ==========================================================================
// tb_pacer.sv : pacer and path rate unit testbench
// ==========================================================================


module tb_pacer;

  import jsn_pkg::*;

  parameter bit FULL = 1'b0;

  localparam jsn_cfg_t Cfg = FULL ? JsnCfgFull : JsnCfgSmall;
  localparam int NumStreams = Cfg.num_streams;
  localparam int NumPaths = Cfg.num_paths;
  localparam int NumPorts = Cfg.num_ports;

  typedef int unsigned uint_t;
  typedef longint unsigned ulong_t;

  // ========================================================================
  // Targets and stand-in timing
  // ========================================================================

  localparam longint MaxOffset = 260;
  localparam real RateTolerance = 1.0e-4;
  localparam longint RatePackets = 10000;

  localparam longint PortBytes = 32;
  localparam longint GrantLatencyMin = 2;
  localparam longint GrantLatencyMax = 5;
  localparam longint ReadLatency = 26;
  localparam longint BurstCycles = 16;
  localparam longint FramerLatency = 2;
  localparam longint LeadReset = 240;
  localparam longint BufBytes = longint'(Cfg.egress_buf_beats) * BeatBytes;

  // Read channel of the read-channel tests: latency of 400 ns and more,
  // data valid on 90 % of cycles, beats of outstanding reads interleaved
  localparam longint ChannelLatencyMin = 26;
  localparam longint ChannelLatencyMax = 52;
  localparam longint ChannelValidPct = 90;

  // A descriptor returning this soon after a RATE write may still see the
  // old reciprocal (reciprocal unit of about 52 cycles plus the pipeline)
  localparam longint RecipWindow = 96;

  // ========================================================================
  // Clock, reset and time
  // ========================================================================

  logic   clk;
  logic   rst_n;
  longint now_cycle;

  initial begin
    clk       = 1'b0;
    rst_n     = 1'b0;
    now_cycle = 0;
  end

  always #5 clk = ~clk;

  // ========================================================================
  // Pacer clock gate
  // ========================================================================

  // The pacer runs on its own gated clock, enabled by its activity as at
  // the top level. +UNGATED keeps the gate open in every cycle.
  logic pacer_clk;
  logic pacer_active;
  bit   ungated;

  initial ungated = $test$plusargs("UNGATED");

  jsn_clock_gate u_pacer_gate (
      .clk_i    (clk),
      .en_i     (pacer_active || ungated),
      .test_en_i(1'b0),
      .clk_o    (pacer_clk)
  );

  // ========================================================================
  // DUT
  // ========================================================================

  time_t                                    time_in;
  logic                                     cfg_wr_valid;
  cfg_write_t                               cfg_wr;
  logic           [SegUnitsW-1:0]           seg_bound         [NumStreams];
  logic                                     sendable_valid;
  sendable_note_t                           sendable;
  logic                                     mode_commit_valid;
  logic                                     mode_commit_ready;
  mode_commit_t                             mode_commit;
  logic                                     grant_req_valid;
  logic                                     grant_req_ready;
  grant_req_t                               grant_req;
  logic                                     grant_rsp_valid;
  grant_rsp_t                               grant_rsp;
  logic                                     desc_valid;
  desc_info_t                               desc;
  logic           [NumPorts-1:0]            depart_valid;
  depart_t                                  depart            [NumPorts];
  logic                                     rate_sample_valid;
  rate_sample_t                             rate_sample;
  logic                                     charge_valid;
  path_debit_t                              charge;
  logic                                     retx_charge_valid;
  path_debit_t                              retx_charge;
  logic                                     retx_claim_valid;
  path_debit_t                              retx_claim;
  logic           [NumPaths-1:0][PortW-1:0] path_port;
  logic           [NumPaths-1:0][TokenW-1:0] path_tokens;
  /* verilator lint_off UNUSEDSIGNAL */  // the stand-in retransmissions take no budget
  logic           [NumPaths-1:0][ LenW-1:0] retx_path_tokens;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [NumPorts-1:0]            pathrate_depart_valid;
  logic           [NumPaths-1:0][ LenW-1:0] retx_tokens;
  logic           [NumPaths-1:0][RateW-1:0] path_rate;
  logic           [NumPaths-1:0][     31:0] path_srtt;
  logic                                     group_close_valid;
  group_close_t                             group_close;
  logic           [NumPorts-1:0]            parity_done_valid;
  parity_done_t                             parity_done       [NumPorts];
  count_pulse_t                             pacer_count;
  count_pulse_t                             pathrate_count;
  logic                                     pathrate_active;
  logic                                     stat_decrease_valid;
  logic           [   PathW-1:0]            stat_decrease_path;

  jsn_pacer #(
      .Cfg(Cfg)
  ) u_pacer (
      .clk                (pacer_clk),
      .rst_n              (rst_n),
      .time_i             (time_in),
      .cfg_wr_valid_i     (cfg_wr_valid),
      .cfg_wr_i           (cfg_wr),
      .seg_bound_i        (seg_bound),
      .sendable_valid_i   (sendable_valid),
      .sendable_i         (sendable),
      .mode_commit_valid_i(mode_commit_valid),
      .mode_commit_ready_i(mode_commit_ready),
      .mode_commit_i      (mode_commit),
      .grant_req_valid_o  (grant_req_valid),
      .grant_req_ready_i  (grant_req_ready),
      .grant_req_o        (grant_req),
      .grant_rsp_valid_i  (grant_rsp_valid),
      .grant_rsp_i        (grant_rsp),
      .group_close_valid_i(group_close_valid),
      .group_close_i      (group_close),
      .desc_valid_i       (desc_valid),
      .desc_i             (desc),
      .depart_valid_i     (depart_valid),
      .depart_i           (depart),
      .parity_done_valid_i(parity_done_valid),
      .parity_done_i      (parity_done),
      .charge_valid_o     (charge_valid),
      .charge_o           (charge),
      .path_port_i        (path_port),
      .path_tokens_i      (path_tokens),
      .path_rate_i        (path_rate),
      .retx_path_tokens_o (retx_path_tokens),
      .count_o            (pacer_count),
      .active_o           (pacer_active)
  );

  // The stand-in's retransmissions and probes have no grant charge, so the
  // path rate unit sees the departures of data and parity frames only
  for (genvar port = 0; port < NumPorts; port++) begin : g_pathrate_depart
    assign pathrate_depart_valid[port] = depart_valid[port]
        && (depart[port].kind == KindData || depart[port].kind == KindParity);
  end

  jsn_pathrate #(
      .Cfg(Cfg)
  ) u_pathrate (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_i             (time_in),
      .cfg_wr_valid_i     (cfg_wr_valid),
      .cfg_wr_i           (cfg_wr),
      .charge_valid_i     (charge_valid),
      .charge_i           (charge),
      .retx_charge_valid_i(retx_charge_valid),
      .retx_charge_i      (retx_charge),
      .retx_claim_valid_i (retx_claim_valid),
      .retx_claim_i       (retx_claim),
      .retx_release_i     ('0),
      .depart_valid_i     (pathrate_depart_valid),
      .depart_i           (depart),
      .rate_sample_valid_i(rate_sample_valid),
      .rate_sample_i      (rate_sample),
      .path_port_o        (path_port),
      .path_tokens_o      (path_tokens),
      .retx_tokens_o      (retx_tokens),
      .path_rate_o        (path_rate),
      .path_srtt_o          (path_srtt),
      .count_o              (pathrate_count),
      .active_o             (pathrate_active),
      .stat_decrease_valid_o(stat_decrease_valid),
      .stat_decrease_path_o (stat_decrease_path)
  );

  // ========================================================================
  // Random numbers (xorshift, fixed seed)
  // ========================================================================

  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic longint rnd_range(input longint low, input longint high);
    return low + longint'(rnd()) % (high - low + 1);
  endfunction

  // ========================================================================
  // Stream and path set-up of the test
  // ========================================================================

  int unsigned st_rate            [NumStreams];
  int          st_segment         [NumStreams];
  // Payload units of the packets that the buffer manager model commits
  int          st_packet          [NumStreams];
  bit          st_ipv6            [NumStreams];
  bit          st_vlan            [NumStreams];
  int          st_path            [NumStreams];
  int          st_path_b          [NumStreams];
  bit          st_two             [NumStreams];
  int          st_k               [NumStreams];
  int          st_r               [NumStreams];
  bit          src_on             [NumStreams];
  int          src_backlog        [NumStreams];
  longint      src_min_len        [NumStreams];
  longint      src_max_len        [NumStreams];
  longint      q_len              [NumStreams] [$];
  bit          need               [NumStreams];
  int          need_total;
  int unsigned pa_rate            [  NumPaths];
  int unsigned pa_depth           [  NumPaths];
  int          pa_port            [  NumPaths];
  int          bm_path            [NumStreams];
  int          bm_path_b          [NumStreams];
  bit          bm_two             [NumStreams];
  int          bm_k               [NumStreams];
  int          bm_r               [NumStreams];
  bit          bm_ipv6            [NumStreams];
  bit          bm_vlan            [NumStreams];
  longint      mac_stall_pct = 12;
  int          trace_stream = -1;
  int          departure_log = 0;
  int          lead_setting;
  int          depth_setting;
  longint      lead = LeadReset;
  string       test_name;

  // Streams whose source is below its backlog, so commits skip a full scan
  function automatic void update_need(input int stream);
    bit value;
    value = src_on[stream] && (q_len[stream].size() < src_backlog[stream]);
    if (value && !need[stream]) need_total++;
    if (!value && need[stream]) need_total--;
    need[stream] = value;
  endfunction

  function automatic void set_source(input int stream, input bit on);
    src_on[stream] = on;
    update_need(stream);
  endfunction

  function automatic longint header_len(input int stream);
    return 42 + 32 + (st_vlan[stream] ? 4 : 0) + (st_ipv6[stream] ? 20 : 0);
  endfunction

  // Segment bound of the buffer manager model
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      seg_bound[s] = SegUnitsW'((st_packet[s] > st_segment[s]) ? st_packet[s] : st_segment[s]);
    end
  end

  // The segment bound that the buffer manager gives covers SEGMENT and
  // every packet in the ring
  function automatic longint bound_bytes(input int stream);
    int units;
    units = (st_packet[stream] > st_segment[stream]) ? st_packet[stream] : st_segment[stream];
    return longint'(units) * 64;
  endfunction

  function automatic longint max_frame(input int stream);
    return bound_bytes(stream) + header_len(stream);
  endfunction

  // Header bytes of the mode the buffer manager holds
  function automatic longint bm_header_len(input int stream);
    return 42 + 32 + (bm_vlan[stream] ? 4 : 0) + (bm_ipv6[stream] ? 20 : 0);
  endfunction

  // A parity frame is paced and charged at the maximum frame plus 16 bytes
  function automatic longint bm_parity_bytes(input int stream);
    return bound_bytes(stream) + bm_header_len(stream) + 16;
  endfunction

  function automatic int bm_slot_path(input int stream, input int slot);
    return (slot != 0) ? bm_path_b[stream] : bm_path[stream];
  endfunction

  function automatic int port_of(input int stream);
    return pa_port[st_path[stream]];
  endfunction

  // ========================================================================
  // Reference: reciprocals and ideal times from the rate definition
  // ========================================================================

  longint unsigned ref_recip      [NumStreams];
  longint unsigned ref_recip_prev [NumStreams];
  bit              ref_prev_valid [NumStreams];
  longint          ref_write_time [NumStreams];
  bit              ref_rate_zero  [NumStreams];
  longint unsigned ref_ideal      [NumStreams];
  bit              ref_ideal_valid[NumStreams];
  bit              ref_scheduled  [NumStreams];
  longint unsigned ideal_q        [NumStreams] [$];
  longint          ref_correct    [NumStreams];
  longint          credit_q       [NumStreams] [2][$];
  longint          ref_split      [NumStreams];
  bit              expect_slot    [NumStreams];
  bit              expect_parity  [NumStreams];
  longint          release_time   [NumStreams];
  longint          release_commits[NumStreams];
  longint          desc_len_q     [NumStreams] [$];
  longint          desc_time_q    [NumStreams] [$];

  // Cycles per byte with 24 fraction bits: floor(2^48 / rate), at most 2^48 - 1
  function automatic longint unsigned reciprocal(input int unsigned rate);
    longint unsigned value;
    value = (64'd1 << 48) / longint'(rate);
    if (value > 64'hFFFF_FFFF_FFFF) value = 64'hFFFF_FFFF_FFFF;
    return value;
  endfunction

  function automatic longint ideal_cycles(input longint unsigned ideal);
    return longint'(ideal >> 24);
  endfunction

  // ========================================================================
  // Measurements
  // ========================================================================

  longint departures;
  longint misses;
  longint offset_min;
  longint offset_max;
  longint errors;
  longint dep_count                  [NumStreams];
  longint parity_dep_count           [NumStreams];
  longint seg_first                  [NumStreams];
  longint seg_n                      [NumStreams];
  real    seg_bytes                  [NumStreams];
  real    rate_error                 [NumStreams];
  bit     rate_done                  [NumStreams];
  bit     check_offsets              [NumStreams];
  longint rate_packets = RatePackets;
  longint restarts;
  longint keeps;
  longint place_conflicts;
  longint grant_empties;
  longint last_dep                   [NumStreams];
  longint deadlines;
  longint mode_races;
  longint retx_departures;
  longint requeues;
  longint credits;
  longint credit_bytes;
  longint parity_grants;
  longint parity_departures;
  longint group_closes;
  longint waits_answered;
  longint wait_retries;
  longint holds;
  longint split_checked;
  longint dep_path_bytes             [  NumPaths];
  longint dep_slot_bytes             [NumStreams] [2];
  longint fetch_max_bytes            [  NumPorts];
  longint fetch_max_frames           [  NumPorts];
  longint budget_slack;
  bit     budget_exact;

  // Path conformance: bytes granted against depth + rate x window
  real    pa_bytes                   [  NumPaths];
  real    pa_best                    [  NumPaths];
  bit     pa_seen                    [  NumPaths];
  real    pa_excess                  [  NumPaths];
  real    pa_first_time              [  NumPaths];
  real    pa_last_time               [  NumPaths];
  real    pa_total                   [  NumPaths];

  // The same bound over departures, frame by frame
  real    pd_bytes                   [  NumPaths];
  real    pd_best                    [  NumPaths];
  bit     pd_seen                    [  NumPaths];
  real    pd_excess                  [  NumPaths];

  // Departure charges: every data or parity frame is charged its own
  // length, in departure order on its path
  typedef struct {
    longint bytes;
    bit     parity;
  } charge_entry_t;

  charge_entry_t charge_q            [  NumPaths] [$];
  longint        charges_checked;
  longint        parity_charges_checked;

  task automatic error(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", now_cycle, message);
  endtask

  task automatic clear_measurements();
    departures      = 0;
    misses          = 0;
    offset_min      = 0;
    offset_max      = 0;
    restarts        = 0;
    keeps           = 0;
    place_conflicts = 0;
    grant_empties   = 0;
    deadlines       = 0;
    mode_races      = 0;
    retx_departures = 0;
    requeues        = 0;
    credits         = 0;
    credit_bytes    = 0;
    parity_grants   = 0;
    parity_departures = 0;
    group_closes    = 0;
    waits_answered  = 0;
    wait_retries    = 0;
    holds           = 0;
    split_checked   = 0;
    charges_checked = 0;
    parity_charges_checked = 0;
    for (int p = 0; p < NumPorts; p++) begin
      fetch_max_bytes[p]  = 0;
      fetch_max_frames[p] = 0;
    end
    for (int s = 0; s < NumStreams; s++) begin
      dep_count[s]     = 0;
      parity_dep_count[s] = 0;
      last_dep[s]      = 0;
      seg_n[s]         = 0;
      seg_bytes[s]     = 0.0;
      seg_first[s]     = 0;
      rate_error[s]    = 0.0;
      rate_done[s]     = 1'b0;
      check_offsets[s] = 1'b1;
      dep_slot_bytes[s][0] = 0;
      dep_slot_bytes[s][1] = 0;
    end
    for (int p = 0; p < NumPaths; p++) begin
      pa_bytes[p]      = 0.0;
      pa_best[p]       = 0.0;
      pa_seen[p]       = 1'b0;
      pa_excess[p]     = -1.0e30;
      pa_first_time[p] = 0.0;
      pa_last_time[p]  = 0.0;
      pa_total[p]      = 0.0;
      pd_bytes[p]      = 0.0;
      pd_best[p]       = 0.0;
      pd_seen[p]       = 1'b0;
      pd_excess[p]     = -1.0e30;
      dep_path_bytes[p] = 0;
    end
  endtask

  // ========================================================================
  // Stand-in queues
  // ========================================================================

  typedef struct {
    int     stream;
    int     port;
    int     path;
    bit     parity;
    int     slot;
    longint due;
  } pend_rsp_t;

  // A granted frame from its grant to its departure
  typedef struct {
    int     stream;
    int     port;
    int     path;
    longint payload;
    longint header;
    longint desc_due;
    longint desc_time;
    longint data_done;
    longint beats_left;
    longint issue;
    bit     first_beat;
    bit     parity;
    bit     member;
    int     slot;
    bit     group_last;
    int     group_count;
  } granted_t;

  // Parity group of one stream and slot in the buffer manager stand-in
  typedef struct {
    bit     open;
    int     members;
    int     outstanding;
    longint longest;
    longint last_grant;
    int     r;
    int     path;
    int     owed;
    bit     pending;
    longint close_time;
    longint known_time;
    bit     wait_open;
    bit     wait_done;
    longint done_time;
    longint parity_bytes;
  } group_t;

  typedef struct {
    longint due;
    int     stream;
    int     slot;
    int     count;
    longint length;
  } done_entry_t;

  typedef struct {
    int     port;
    int     stream;
    longint frame;
    int     kind;
  } retx_frame_t;

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } cfg_entry_t;

  typedef struct {
    int stream;
    bit drop;
  } note_entry_t;

  // Fetch-ahead model: bytes of a frame from pick to departure
  typedef struct {
    int     stream;
    longint bytes;
    longint header;
    bit     described;
  } fetch_entry_t;

  typedef struct {
    int     port;
    longint bytes;
  } fetch_pick_t;

  pend_rsp_t    rsp_q          [         $];
  granted_t     granted        [longint];
  longint       grant_id;
  longint       desc_list      [         $];
  longint       read_list      [         $];
  int           read_turn;
  longint       port_q         [  NumPorts] [$];
  retx_frame_t  retx_q         [  NumPorts] [$];
  retx_frame_t  retx_desc_q    [         $];
  longint       port_free      [  NumPorts];
  cfg_entry_t   cfg_q          [         $];
  note_entry_t  forced_q       [         $];
  int           mode_q         [         $];
  int           mode_wait;
  longint       last_rsp_due;
  int           commit_pointer;
  bit           read_channel;
  int           retx_pct;
  bit           race_commits;
  bit           race_path_b;
  int           race_paths     [         2];
  fetch_entry_t fetch_q        [  NumPorts] [$];
  fetch_pick_t  fetch_pick_q   [         $];
  longint       mode_commits   [NumStreams];
  longint       stale_commits  [NumStreams];
  bit           stale_open     [NumStreams];
  longint       fetch_bytes    [  NumPorts];
  longint       fetch_frames   [  NumPorts];
  group_t       group          [NumStreams] [2];
  int           desc_slot      [NumStreams];
  longint       desc_bytes     [NumStreams];
  group_close_t close_q        [         $];
  done_entry_t  done_q         [  NumPorts] [$];
  int           group_timeout;
  bit           split_expect   [NumStreams];

  task automatic clear_stand_ins();
    rsp_q.delete();
    cfg_q.delete();
    forced_q.delete();
    mode_q.delete();
    granted.delete();
    desc_list.delete();
    read_list.delete();
    retx_desc_q.delete();
    fetch_pick_q.delete();
    close_q.delete();
    for (int p = 0; p < NumPaths; p++) charge_q[p].delete();
    for (int p = 0; p < NumPorts; p++) begin
      done_q[p].delete();
      port_q[p].delete();
      retx_q[p].delete();
      fetch_q[p].delete();
      port_free[p]    = 0;
      fetch_bytes[p]  = 0;
      fetch_frames[p] = 0;
    end
    for (int s = 0; s < NumStreams; s++) begin
      q_len[s].delete();
      ideal_q[s].delete();
      desc_len_q[s].delete();
      desc_time_q[s].delete();
      ref_ideal_valid[s] = 1'b0;
      ref_scheduled[s]   = 1'b0;
      ref_rate_zero[s]   = 1'b1;
      ref_prev_valid[s]  = 1'b0;
      ref_recip[s]       = 0;
      ref_recip_prev[s]  = 0;
      ref_write_time[s]  = 0;
      src_on[s]          = 1'b0;
      need[s]            = 1'b0;
      bm_path[s]         = 0;
      bm_path_b[s]       = 0;
      bm_two[s]          = 1'b0;
      bm_k[s]            = 0;
      bm_r[s]            = 0;
      ref_correct[s]     = 0;
      ref_split[s]       = 0;
      expect_slot[s]     = 1'b0;
      expect_parity[s]   = 1'b0;
      release_time[s]    = 0;
      release_commits[s] = 0;
      split_expect[s]    = 1'b0;
      for (int x = 0; x < 2; x++) begin
        credit_q[s][x].delete();
        group[s][x] = '{default: 0};
      end
      bm_ipv6[s]         = 1'b0;
      bm_vlan[s]         = 1'b0;
      mode_commits[s]    = 0;
      stale_commits[s]   = 0;
      stale_open[s]      = 1'b0;
    end
    grant_id       = 0;
    read_turn      = 0;
    need_total     = 0;
    mode_wait      = 0;
    last_rsp_due   = 0;
    commit_pointer = 0;
    lead           = LeadReset;
  endtask

  // ========================================================================
  // Configuration helpers
  // ========================================================================

  function automatic logic [ApbAddrW-1:0] path_reg(input int path, input logic [6:0] offset);
    return RegPathBase + ApbAddrW'(path * PathBlockBytes) + ApbAddrW'(offset);
  endfunction

  task automatic write_cfg(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    cfg_entry_t entry;
    entry.addr = addr;
    entry.data = data;
    cfg_q.push_back(entry);
  endtask

  // +DEPTH replaces the depth of every path, to probe the depth rule
  task automatic setup_path(input int path, input int port, input real rate, input int depth);
    if (depth_setting > 0) depth = depth_setting;
    pa_port[path]  = port;
    pa_rate[path]  = uint_t'(rate * 16777216.0);
    pa_depth[path] = depth;
    write_cfg(path_reg(path, PathPort), 32'(port));
    write_cfg(path_reg(path, PathRate), pa_rate[path]);
    write_cfg(path_reg(path, PathDepth), 32'(depth));
  endtask

  task automatic setup_stream(input int stream, input int path, input int segment, input bit ipv6,
                              input bit vlan);
    st_path[stream]    = path;
    st_segment[stream] = segment;
    st_packet[stream]  = segment;
    st_ipv6[stream]    = ipv6;
    st_vlan[stream]    = vlan;
    write_cfg(stream_reg(StreamW'(stream), StrSegment), 32'(segment));
    mode_q.push_back(stream);
  endtask

  // Parity and two-path fields of the next mode commit of the stream
  task automatic set_groups(input int stream, input int k, input int r);
    st_k[stream] = k;
    st_r[stream] = r;
  endtask

  task automatic set_two_path(input int stream, input int path_b);
    st_two[stream]    = 1'b1;
    st_path_b[stream] = path_b;
  endtask

  task automatic set_rate(input int stream, input real bytes_per_cycle);
    st_rate[stream] = uint_t'(bytes_per_cycle * 16777216.0);
    write_cfg(stream_reg(StreamW'(stream), StrRate), st_rate[stream]);
  endtask

  task automatic wait_cycles(input longint cycles);
    repeat (int'(cycles)) @(posedge clk);
  endtask

  task automatic wait_data_departure(input int port);
    do @(posedge clk); while (!(depart_valid[port] && depart[port].kind == KindData));
  endtask

  task automatic wait_config();
    while (cfg_q.size() != 0 || mode_q.size() != 0 || mode_commit_valid) @(posedge clk);
  endtask

  // ========================================================================
  // Reference checks on the scheduler's ideal times
  // ========================================================================

  wire        sched_valid = u_pacer.sched_valid;
  wire [ 6:0] sched_stream = u_pacer.sched_stream;
  wire [63:0] sched_ideal = u_pacer.sched_ideal;
  wire [ 2:0] sched_kind = u_pacer.sched_kind;
  wire        sched_slot = u_pacer.sched_slot;

  // Minimum advance of an update that takes back a parity correction
  localparam longint MinAdvance = 64;

  task automatic on_sched(input longint t);
    int              s;
    longint unsigned expected;
    longint unsigned other;
    bit              ambiguous;
    longint          length;
    longint          desc_time;
    s = int'(sched_stream);
    unique case (sched_kind)
      3'd0: begin
        longint consume;
        if (desc_len_q[s].size() == 0) begin
          error($sformatf("stream %0d ideal update with no descriptor", s));
          return;
        end
        length    = desc_len_q[s].pop_front();
        desc_time = desc_time_q[s].pop_front();

        // Bytes owed back by earlier parity frames shorten the advance, down
        // to MinAdvance bytes
        consume   = (length > MinAdvance) ? length - MinAdvance : 0;
        if (ref_correct[s] < consume) consume = ref_correct[s];
        ref_correct[s] -= consume;
        length -= consume;
        expected  = ref_ideal[s] + ulong_t'(length) * ref_recip[s];
        ambiguous = ref_prev_valid[s] && (desc_time - ref_write_time[s] < RecipWindow);
        other     = ref_ideal[s] + ulong_t'(length) * ref_recip_prev[s];
        if (sched_ideal == expected) begin
          ref_ideal[s] = expected;
        end else if (ambiguous && sched_ideal == other) begin
          ref_ideal[s] = other;
        end else begin
          error($sformatf("stream %0d next ideal %0h, reference %0h", s, sched_ideal, expected));
          ref_ideal[s] = sched_ideal;
        end
      end
      3'd3: begin
        requeues++;
        if (sched_ideal != ref_ideal[s]) begin
          error($sformatf("stream %0d requeued at %0h, reference %0h", s, sched_ideal, ref_ideal[s]
                ));
        end
        return;
      end
      3'd4: begin
        int slot;
        slot = int'(sched_slot);
        if (credit_q[s][slot].size() == 0) begin
          error($sformatf("stream %0d slot %0d correction with no parity done", s, slot));
        end else begin
          ref_correct[s] += credit_q[s][slot].pop_front();
          credits++;
        end
        return;
      end
      3'd1: begin
        keeps++;
        if (!ref_ideal_valid[s]) begin
          error($sformatf("stream %0d kept a schedule it never had", s));
        end else if (sched_ideal != ref_ideal[s]) begin
          error($sformatf("stream %0d kept ideal %0h, reference %0h", s, sched_ideal, ref_ideal[s]
                ));
        end else if (ideal_cycles(ref_ideal[s]) < t - 8) begin
          error($sformatf(
                "stream %0d kept a schedule %0d cycles late", s, t - ideal_cycles(ref_ideal[s])));
        end
        ref_ideal[s] = sched_ideal;
      end
      default: begin
        longint t0;
        longint frame_cycles;
        longint gap;
        longint buckets;
        restarts++;
        t0 = ideal_cycles(sched_ideal);
        frame_cycles = (max_frame(s) + PortBytes - 1) / PortBytes;
        gap = longint'((longint'(max_frame(s)) * ref_recip[s]) >> 24);
        buckets = (max_frame(s) < 768) ? 1 : (max_frame(s) + 256) / 512;
        if (max_frame(s) > BufBytes / 2 + 98) buckets += 7;
        if (ref_ideal_valid[s] && ideal_cycles(ref_ideal[s]) > t + 8) begin
          error($sformatf(
                "stream %0d restarted %0d cycles before its ideal time",
                s,
                ideal_cycles(
                    ref_ideal[s]
                ) - t
                ));
        end
        if (t0 < t + lead - 160 || t0 > t + lead + 16 * (buckets + 2) + gap + 16) begin
          error($sformatf(
                "stream %0d placed at %0d, outside [%0d, %0d]",
                s,
                t0,
                t + lead - 160,
                t + lead + 16 * (buckets + 2) + gap + 16
                ));
        end
        for (int o = 0; o < NumStreams; o++) begin
          if (o != s && ref_scheduled[o] && port_of(o) == port_of(s)) begin
            longint distance;
            distance = ideal_cycles(ref_ideal[o]) - t0;
            if (distance < 0) distance = -distance;
            // The wheel resolves places to a bucket, and a stream's release
            // can sit anywhere in its bucket, so two buckets are allowed
            if (distance < frame_cycles - 32 && ideal_cycles(ref_ideal[o]) > t) begin
              place_conflicts++;
              if (trace_stream >= 0) begin
                $display("trace %0d: stream %0d placed at %0d, %0d cycles from stream %0d", t, s,
                         t0, distance, o);
              end
            end
          end
        end
        ref_ideal[s]   = sched_ideal;
        ref_correct[s] = 0;
        seg_n[s]       = 0;
      end
    endcase
    ref_ideal_valid[s] = 1'b1;
    ref_scheduled[s]   = 1'b1;
  endtask

  // ========================================================================
  // Departure checks
  // ========================================================================

  task automatic on_departure(input int stream, input longint frame_bytes, input longint t,
                              input int port);
    int              s;
    longint unsigned ideal;
    longint          offset;
    s = stream;
    departures++;
    dep_count[s]++;
    last_dep[s] = t;
    if (ideal_q[s].size() == 0) begin
      error($sformatf("stream %0d departed with no ideal slot", s));
      return;
    end
    ideal  = ideal_q[s].pop_front();
    offset = t - ideal_cycles(ideal);

    // Departure log for the offline feasibility check
    if (departure_log != 0) begin
      $fdisplay(departure_log, "%0d %0d %0d %0d %0d", port, s, ideal_cycles(ideal), t,
                (frame_bytes + PortBytes - 1) / PortBytes);
    end
    if (check_offsets[s]) begin
      if (offset < offset_min) offset_min = offset;
      if (offset > offset_max) offset_max = offset;
      if (offset > MaxOffset || offset < -MaxOffset) begin
        misses++;
        if (misses <= 5) begin
          $display("miss %0d: stream %0d departed %0d cycles from its ideal slot", t, s, offset);
        end
      end
    end

    // Mean rate over rate_packets departures: bytes of the first n - 1
    // frames over the time from the first to the last start
    if (seg_n[s] == 0) begin
      seg_first[s] = t;
      seg_bytes[s] = 0.0;
    end
    seg_n[s]++;
    if (seg_n[s] == rate_packets && !rate_done[s] && st_rate[s] != 0) begin
      real measured;
      real set;
      measured      = seg_bytes[s] / real'(t - seg_first[s]);
      set           = real'(st_rate[s]) / 16777216.0;
      rate_error[s] = (measured - set) / set;
      rate_done[s]  = 1'b1;
    end
    seg_bytes[s] += real'(frame_bytes);
  endtask

  // Running check of bytes(i..j) <= depth + rate * (t_j - t_i) at grants
  task automatic on_path_grant(input int path, input longint bytes, input longint t);
    real rate;
    real excess;
    rate = real'(pa_rate[path]) / 16777216.0;
    if (!pa_seen[path]) begin
      pa_seen[path]       = 1'b1;
      pa_first_time[path] = real'(t);
      pa_best[path]       = rate * real'(t);
    end else if (rate * real'(t) - pa_bytes[path] > pa_best[path]) begin
      pa_best[path] = rate * real'(t) - pa_bytes[path];
    end
    pa_bytes[path] += real'(bytes);
    pa_total[path] += real'(bytes);
    pa_last_time[path] = real'(t);
    excess = pa_bytes[path] - rate * real'(t) + pa_best[path] - real'(pa_depth[path]);
    if (excess > pa_excess[path]) pa_excess[path] = excess;
  endtask

  // The same bound at every departure, with the path of the grant
  task automatic on_path_depart(input int path, input longint bytes, input longint t);
    real rate;
    real excess;
    rate = real'(pa_rate[path]) / 16777216.0;
    if (!pd_seen[path]) begin
      pd_seen[path] = 1'b1;
      pd_best[path] = rate * real'(t);
    end else if (rate * real'(t) - pd_bytes[path] > pd_best[path]) begin
      pd_best[path] = rate * real'(t) - pd_bytes[path];
    end
    pd_bytes[path] += real'(bytes);
    excess = pd_bytes[path] - rate * real'(t) + pd_best[path] - real'(pa_depth[path]);
    if (excess > pd_excess[path]) pd_excess[path] = excess;
  endtask

  task automatic charge_model();
    int            path;
    charge_entry_t expected;
    if (!charge_valid) return;
    path = int'(charge.path);
    if (charge_q[path].size() == 0) begin
      error($sformatf("path %0d charged %0d bytes with no departure", path, charge.bytes));
      return;
    end
    expected = charge_q[path].pop_front();
    charges_checked++;
    if (expected.parity) parity_charges_checked++;
    if (longint'(charge.bytes) != expected.bytes) begin
      error($sformatf("path %0d charged %0d bytes for a %s frame of %0d", path, charge.bytes,
                      expected.parity ? "parity" : "data", expected.bytes));
    end
  endtask

  // ========================================================================
  // Fetch-ahead model, checked against the port budget
  // ========================================================================

  // Events are taken in the cycle the DUT samples them. A frame counts at
  // its maximum frame from its pick, at the granted mode's maximum frame
  // from its grant and at its length from its descriptor to its departure.
  task automatic fetch_model();
    if (u_pacer.pick_valid) begin
      int          s;
      fetch_pick_t pick;
      s          = int'(u_pacer.pick_stream);
      pick.port  = int'(u_pacer.pick_port);
      pick.bytes = bound_bytes(s) + bm_header_len(s) + (expect_parity[s] ? 16 : 0);
      fetch_pick_q.push_back(pick);
      fetch_bytes[pick.port] += pick.bytes;
      fetch_frames[pick.port]++;
    end
    if (grant_rsp_valid) begin
      fetch_pick_t pick;
      int          port;
      pick = fetch_pick_q.pop_front();
      port = pick.port;
      fetch_bytes[port] -= pick.bytes;
      if (grant_rsp.status == GrantOk) begin
        fetch_entry_t entry;
        entry.stream = int'(grant_rsp.frame.stream);
        entry.header    = 74 + (grant_rsp.frame.mode.vlan ? 4 : 0)
                        + (grant_rsp.frame.mode.ip_version == IpV6 ? 20 : 0);
        entry.bytes = bound_bytes(entry.stream) + entry.header;
        entry.described = 1'b0;
        if (grant_rsp.frame.kind == KindParity) begin
          entry.bytes += 16;
          entry.described = 1'b1;
        end
        fetch_q[port].push_back(entry);
        fetch_bytes[port] += entry.bytes;
      end else begin
        fetch_frames[port]--;
      end
    end
    if (desc_valid && (desc.kind == KindData || desc.kind == KindParity)) begin
      int port;
      bit found;
      port  = int'(desc.port);
      found = 1'b0;
      foreach (fetch_q[port][i]) begin
        if (!found && !fetch_q[port][i].described && fetch_q[port][i].stream == int'(desc.stream))
        begin
          fetch_bytes[port] += longint'(desc.length) + fetch_q[port][i].header
                             - fetch_q[port][i].bytes;
          fetch_q[port][i].bytes     = longint'(desc.length) + fetch_q[port][i].header;
          fetch_q[port][i].described = 1'b1;
          found                      = 1'b1;
        end
      end
      if (!found) error($sformatf("descriptor of stream %0d with no granted frame", desc.stream));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (depart_valid[p] && (depart[p].kind == KindData || depart[p].kind == KindParity)) begin
        fetch_entry_t entry;
        entry = fetch_q[p].pop_front();
        if (entry.stream != int'(depart[p].stream) || !entry.described) begin
          error($sformatf("port %0d departure of stream %0d out of grant order", p, depart[p].stream
                ));
        end
        fetch_bytes[p] -= entry.bytes;
        fetch_frames[p]--;
      end
      if (fetch_bytes[p] > fetch_max_bytes[p]) fetch_max_bytes[p] = fetch_bytes[p];
      if (fetch_frames[p] > fetch_max_frames[p]) fetch_max_frames[p] = fetch_frames[p];
      // One frame of any size may be fetched into an empty budget
      if (fetch_bytes[p] > BufBytes + budget_slack && fetch_frames[p] > 1) begin
        error($sformatf(
              "port %0d has %0d bytes fetched ahead, budget %0d", p, fetch_bytes[p], BufBytes));
      end
      if (fetch_frames[p] > longint'(jsn_pacer_pkg::FetchFrames)) begin
        error($sformatf("port %0d has %0d frames fetched ahead", p, fetch_frames[p]));
      end
    end
  endtask

  // The DUT's counts after the previous edge against the model's
  task automatic fetch_compare();
    if (!budget_exact) return;
    for (int p = 0; p < NumPorts; p++) begin
      if (longint'(u_pacer.u_fetch.bytes[p]) != fetch_bytes[p]
          || longint'(u_pacer.u_fetch.frames[p]) != fetch_frames[p]) begin
        error($sformatf(
              "port %0d fetch-ahead %0d bytes in %0d frames, model %0d in %0d",
              p,
              u_pacer.u_fetch.bytes[p],
              u_pacer.u_fetch.frames[p],
              fetch_bytes[p],
              fetch_frames[p]
              ));
      end
    end
  endtask

  // ========================================================================
  // Parity groups and two-path split, as the pacer must see them
  // ========================================================================

  // A close reaches the pacer in the cycle its pulse is driven, and shows
  // from the next cycle on
  function automatic bit known_owed(input int stream, input int slot, input longint t);
    return group[stream][slot].owed > 0 && group[stream][slot].close_time < t;
  endfunction

  // The slot waits from the cycle after its last parity grant response up
  // to and including the cycle of its parity done
  function automatic bit pacer_wait(input int stream, input int slot, input longint t);
    group_t g;
    g = group[stream][slot];
    return g.known_time != 0 && g.known_time < t && !(g.done_time > g.known_time && g.done_time < t);
  endfunction

  // Next frame of a released stream from 6.6 and 6.9: owed parity first,
  // slot A first, else the data slot from the sign of the accumulator
  task automatic release_model(input longint t);
    int s;
    bit owed_a;
    bit owed_b;
    bit parity;
    bit slot;
    bit hold;
    if (!u_pacer.release_valid) return;
    s      = int'(u_pacer.release_stream);
    owed_a = known_owed(s, 0, t);
    owed_b = known_owed(s, 1, t);
    parity = owed_a || owed_b;
    slot   = owed_a ? 1'b0 : owed_b ? 1'b1 : (bm_two[s] && ref_split[s] > 0);
    hold   = !parity && pacer_wait(s, int'(slot), t);
    expect_parity[s]   = parity;
    expect_slot[s]     = slot;
    release_time[s]    = t;
    release_commits[s] = mode_commits[s];
    if (ref_rate_zero[s] && !parity) return;
    if (u_pacer.release_parity != parity || u_pacer.release_slot != slot
        || u_pacer.release_hold != hold) begin
      error($sformatf(
            "stream %0d released as parity %0d slot %0d hold %0d, reference %0d %0d %0d",
            s,
            u_pacer.release_parity,
            u_pacer.release_slot,
            u_pacer.release_hold,
            parity,
            slot,
            hold
            ));
    end
    if (hold) holds++;
  endtask

  // The accumulator of 6.6, in byte x 8.24 units: a frame on path A adds
  // its length times RATE_NOW of path B, a frame on path B subtracts its
  // length times RATE_NOW of path A, saturating at 2^47. A commit zeroes it
  // before a descriptor of the same cycle.
  task automatic split_model();
    longint limit;
    limit = longint'(1) << 47;
    if (mode_commit_valid && mode_commit_ready) ref_split[int'(mode_commit.stream)] = 0;
    if (desc_valid && desc.kind == KindData && bm_two[int'(desc.stream)]) begin
      int     s;
      longint product;
      s = int'(desc.stream);
      if (desc_slot[s] != 0) begin
        product = desc_bytes[s] * longint'(path_rate[bm_path[s]]);
        ref_split[s] -= product;
      end else begin
        product = desc_bytes[s] * longint'(path_rate[bm_path_b[s]]);
        ref_split[s] += product;
      end
      if (ref_split[s] > limit) ref_split[s] = limit;
      if (ref_split[s] < -limit) ref_split[s] = -limit;
      split_checked++;
    end
  endtask

  task automatic check_request_order(input int s, input int slot, input bit parity,
                                     input longint t);
    longint known;
    known = release_time[s];
    if (parity) begin
      parity_grants++;
      if (group[s][slot].owed == 0) begin
        error($sformatf("stream %0d asked parity on slot %0d with none owed", s, slot));
      end
      if (slot == 1 && known_owed(s, 0, known)) begin
        error($sformatf("stream %0d asked parity on slot B with slot A owed", s));
      end
      if (int'(grant_req.path) != group[s][slot].path) begin
        error($sformatf("stream %0d parity on path %0d, group path %0d", s, grant_req.path,
                        group[s][slot].path));
      end
      return;
    end
    for (int x = 0; x < 2; x++) begin
      if (known_owed(s, x, known)) begin
        error($sformatf("stream %0d asked data with parity owed on slot %0d", s, x));
      end
    end
    if (pacer_wait(s, slot, known)) begin
      error($sformatf("stream %0d asked data on slot %0d before its parity done", s, slot));
    end
    if (group[s][slot].wait_open) begin
      if (group[s][slot].wait_done) begin
        wait_retries++;
        group[s][slot].wait_open = 1'b0;
        group[s][slot].wait_done = 1'b0;
      end else if (group[s][slot].close_time < known) begin
        error($sformatf("stream %0d retried slot %0d before its parity done", s, slot));
      end
    end
    if (bm_two[s] && release_commits[s] == mode_commits[s] && slot != int'(expect_slot[s])) begin
      error($sformatf("stream %0d data on slot %0d, accumulator gives %0d", s, slot,
                      expect_slot[s]));
    end
  endtask

  // The group owes r parity frames and its data grants wait until its
  // parity done. The close reaches the pacer through one pulse per cycle.
  task automatic close_group(input int s, input int slot);
    group_close_t close;
    group[s][slot].open       = 1'b0;
    group[s][slot].owed       = group[s][slot].r;
    group[s][slot].pending    = 1'b1;
    group[s][slot].close_time = 64'h7FFF_FFFF_FFFF_FFFF;
    close.stream              = StreamW'(s);
    close.slot                = slot[0];
    close.path                = PathW'(group[s][slot].path);
    close.count               = RW'(group[s][slot].r);
    close_q.push_back(close);
    group_closes++;
  endtask

  // ========================================================================
  // Stand-ins: buffer manager, read engine and framers
  // ========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wr_valid      <= 1'b0;
      sendable_valid    <= 1'b0;
      mode_commit_valid <= 1'b0;
      mode_commit_ready <= 1'b0;
      grant_req_ready   <= 1'b0;
      grant_rsp_valid   <= 1'b0;
      desc_valid        <= 1'b0;
      depart_valid      <= '0;
      retx_charge_valid <= 1'b0;
      retx_claim_valid  <= 1'b0;
      rate_sample_valid <= 1'b0;
      group_close_valid <= 1'b0;
      parity_done_valid <= '0;
    end else begin
      longint t;
      longint next;
      t    = now_cycle;
      next = t + 1;

      // ------------------------------------------------------------------
      // Outputs of the cycle just ended
      // ------------------------------------------------------------------

      fetch_compare();
      fetch_model();
      release_model(t);
      split_model();
      charge_model();

      if (grant_req_valid && grant_req_ready) begin
        pend_rsp_t        entry;
        int               s;
        int               slot;
        bit               parity;
        logic      [31:0] expected;
        s      = int'(grant_req.stream);
        slot   = int'(grant_req.slot);
        parity = (grant_req.kind == KindParity);
        if (grant_req.kind != KindData && !parity) begin
          error("grant request of a kind other than data or parity");
        end
        if (!parity && int'(grant_req.port) != pa_port[bm_slot_path(s, slot)]) begin
          error($sformatf(
                "stream %0d requested on port %0d, its path is on port %0d",
                s,
                grant_req.port,
                pa_port[bm_slot_path(s, slot)]
                ));
        end
        check_request_order(s, slot, parity, t);
        expected = 32'(ideal_cycles(ref_ideal[s]) + MaxOffset);
        deadlines++;
        if (grant_req.deadline != expected) begin
          error($sformatf("stream %0d deadline %0h, reference %0h", s, grant_req.deadline, expected
                ));
        end
        if (int'(grant_req.port) != pa_port[int'(grant_req.path)]) begin
          error($sformatf(
                "stream %0d requested on port %0d for path %0d on port %0d",
                s,
                grant_req.port,
                grant_req.path,
                pa_port[int'(grant_req.path)]
                ));
        end

        // After a stale answer the stream must come back on its new path
        // unless another commit has moved it since
        if (!parity && stale_open[s] && mode_commits[s] == stale_commits[s]
            && int'(grant_req.path) != bm_slot_path(s, slot)) begin
          error($sformatf(
                "stream %0d requested again on path %0d after a stale answer, its path is %0d",
                s,
                grant_req.path,
                bm_slot_path(s, slot)
                ));
        end
        stale_open[s] = 1'b0;

        entry.stream = s;
        entry.port   = int'(grant_req.port);
        entry.path   = int'(grant_req.path);
        entry.parity = parity;
        entry.slot   = slot;
        entry.due    = t + rnd_range(GrantLatencyMin, GrantLatencyMax);
        if (entry.due <= last_rsp_due) entry.due = last_rsp_due + 1;
        last_rsp_due = entry.due;
        rsp_q.push_back(entry);

        // Path change racing the grant: move the stream to the other path
        if (race_commits && (s % 2 == 0) && mode_q.size() == 0 && rnd_range(0, 3) == 0) begin
          st_path[s] = (st_path[s] == race_paths[0]) ? race_paths[1] : race_paths[0];
          mode_q.push_back(s);
        end
        if (race_path_b && !parity && slot == 1 && s == 0 && mode_q.size() == 0
            && rnd_range(0, 3) == 0) begin
          st_path_b[s] = (st_path_b[s] == race_paths[0]) ? race_paths[1] : race_paths[0];
          mode_q.push_back(s);
        end
      end

      if (sched_valid) on_sched(t);

      if (trace_stream >= 0) begin
        if (u_pacer.release_valid && int'(u_pacer.release_stream) == trace_stream) begin
          $display("trace %0d: stream %0d released, ideal %0d", t, trace_stream, ideal_cycles(
                   ref_ideal[trace_stream]));
        end
        if (u_pacer.pick_valid && int'(u_pacer.pick_stream) == trace_stream) begin
          $display("trace %0d: stream %0d picked", t, trace_stream);
        end
      end

      // ------------------------------------------------------------------
      // Inputs of the next cycle
      // ------------------------------------------------------------------

      grant_req_ready <= (rnd() % 10) != 0;
      time_in.cycle   <= 32'(next);

      // Grant responses in request order, with the mode the buffer manager
      // holds at that moment. Parity groups per stream and slot as in 6.9.
      grant_rsp_valid <= 1'b0;
      if (rsp_q.size() != 0 && rsp_q[0].due <= next) begin
        pend_rsp_t  entry;
        grant_rsp_t response;
        int         s;
        int         x;
        entry                 = rsp_q.pop_front();
        s                     = entry.stream;
        x                     = entry.slot;
        response              = '0;
        response.frame.port   = PortW'(entry.port);
        response.frame.kind   = entry.parity ? KindParity : KindData;
        response.frame.stream = StreamW'(s);
        response.frame.mode.ip_version = bm_ipv6[s] ? IpV6 : IpV4;
        response.frame.mode.vlan       = bm_vlan[s];
        response.frame.mode.path_a     = PathW'(bm_path[s]);
        if (entry.parity) begin
          if (group[s][x].owed > 0) begin
            granted_t frame;
            response.status     = GrantOk;
            response.frame.path = PathW'(group[s][x].path);
            group[s][x].owed--;
            group[s][x].parity_bytes = bm_parity_bytes(s);
            frame.stream      = s;
            frame.port        = entry.port;
            frame.path        = group[s][x].path;
            frame.payload     = 16 + group[s][x].longest;
            frame.header      = bm_header_len(s);
            frame.desc_time   = next;
            frame.desc_due    = next;
            frame.data_done   = next;
            frame.issue       = next;
            frame.first_beat  = 1'b1;
            frame.beats_left  = 0;
            frame.parity      = 1'b1;
            frame.member      = 1'b0;
            frame.slot        = x;
            frame.group_last  = (group[s][x].owed == 0);
            frame.group_count = group[s][x].r;
            if (frame.group_last) group[s][x].known_time = next;
            granted[grant_id] = frame;
            port_q[entry.port].push_back(grant_id);
            grant_id++;
            ideal_q[s].push_back(ref_ideal[s]);
            desc_len_q[s].push_back(bm_parity_bytes(s));
            desc_time_q[s].push_back(next);
            ref_scheduled[s] = 1'b0;
            on_path_grant(frame.path, frame.payload + frame.header, next);
          end else begin
            response.status = GrantEmpty;
            error($sformatf("stream %0d parity grant on slot %0d with none owed", s, x));
          end
        end else if (entry.path != bm_slot_path(s, x) || (x != 0 && !bm_two[s])) begin
          // Picked for a path that a commit has since replaced
          response.status = GrantStale;
          mode_races++;
          stale_open[s]    = 1'b1;
          stale_commits[s] = mode_commits[s];
        end else if (group[s][x].pending) begin
          response.status = GrantWait;
          waits_answered++;
          group[s][x].wait_open = 1'b1;
          group[s][x].wait_done = 1'b0;
        end else if (q_len[s].size() != 0) begin
          granted_t frame;
          response.frame.path            = PathW'(bm_slot_path(s, x));
          response.status                = GrantOk;
          frame.stream                   = s;
          frame.port                     = entry.port;
          frame.path                     = bm_slot_path(s, x);
          frame.payload                  = q_len[s].pop_front();
          frame.header                   = bm_header_len(s);
          frame.desc_time                = -1;
          frame.first_beat               = 1'b0;
          frame.beats_left               = 1 + (frame.payload + 63) / 64;
          frame.parity                   = 1'b0;
          frame.member                   = (bm_r[s] != 0);
          frame.slot                     = x;
          frame.group_last               = 1'b0;
          frame.group_count              = 0;
          update_need(s);
          if (frame.member) begin
            if (!group[s][x].open) begin
              group[s][x].open    = 1'b1;
              group[s][x].members = 0;
              group[s][x].longest = 0;
              group[s][x].r       = bm_r[s];
              group[s][x].path    = bm_slot_path(s, x);
            end
            group[s][x].members++;
            group[s][x].outstanding++;
            group[s][x].last_grant = next;
            if (frame.payload > group[s][x].longest) group[s][x].longest = frame.payload;
            if (group[s][x].members == bm_k[s]) close_group(s, x);
          end
          if (read_channel) begin
            frame.issue     = next + rnd_range(ChannelLatencyMin, ChannelLatencyMax);
            frame.desc_due  = -1;
            frame.data_done = -1;
            read_list.push_back(grant_id);
          end else begin
            frame.issue    = next;
            frame.desc_due = next + ReadLatency + rnd_range(0, BurstCycles);
            if (port_q[entry.port].size() != 0
                && frame.desc_due <= granted[port_q[entry.port][$]].desc_due) begin
              frame.desc_due = granted[port_q[entry.port][$]].desc_due + 1;
            end
            frame.data_done = frame.desc_due;
            desc_list.push_back(grant_id);
          end
          granted[grant_id] = frame;
          port_q[entry.port].push_back(grant_id);
          grant_id++;
          ideal_q[s].push_back(ref_ideal[s]);
          ref_scheduled[s] = 1'b0;
          on_path_grant(frame.path, frame.payload + frame.header, next);
        end else begin
          response.status = GrantEmpty;
          grant_empties++;
        end
        grant_rsp_valid <= 1'b1;
        grant_rsp       <= response;
      end

      // Group closes reach the pacer one per cycle. The group timeout closes
      // an idle group whose members have all departed, at a random moment
      // past GROUP_TIMEOUT, so that some closes race a data grant.
      group_close_valid <= 1'b0;
      if (close_q.size() != 0) begin
        group_close_t close;
        close = close_q.pop_front();
        group[int'(close.stream)][int'(close.slot)].close_time = next;
        group_close_valid <= 1'b1;
        group_close       <= close;
      end
      if (group_timeout > 0) begin
        for (int s = 0; s < NumStreams; s++) begin
          for (int x = 0; x < 2; x++) begin
            if (group[s][x].open && group[s][x].outstanding == 0
                && next - group[s][x].last_grant >= longint'(group_timeout)
                && rnd_range(0, 7) == 0) begin
              close_group(s, x);
            end
          end
        end
      end

      // Parity done after the tlast of a group's last parity frame
      for (int p = 0; p < NumPorts; p++) begin
        parity_done_valid[p] <= 1'b0;
        if (done_q[p].size() != 0 && done_q[p][0].due <= next) begin
          done_entry_t  done;
          parity_done_t item;
          longint       excess;
          done = done_q[p].pop_front();
          item = '0;
          item.stream = StreamW'(done.stream);
          item.slot   = done.slot[0];
          item.count  = RW'(done.count);
          item.length = LenW'(done.length);
          parity_done_valid[p] <= 1'b1;
          parity_done[p]       <= item;
          group[done.stream][done.slot].pending   = 1'b0;
          group[done.stream][done.slot].done_time = next;
          if (group[done.stream][done.slot].wait_open) begin
            group[done.stream][done.slot].wait_done = 1'b1;
          end
          excess = group[done.stream][done.slot].parity_bytes - done.length;
          if (excess < 0) excess = 0;
          credit_q[done.stream][done.slot].push_back(longint'(done.count) * excess);
          credit_bytes += longint'(done.count) * excess;
        end
      end

      // Read channel: one beat on 90 % of cycles, taken in turn from the
      // reads whose latency has passed. The descriptor comes with the
      // first beat.
      if (read_channel && read_list.size() != 0 && rnd_range(0, 99) < ChannelValidPct) begin
        int count;
        count = read_list.size();
        for (int k = 0; k < count; k++) begin
          int     index;
          longint id;
          index = (read_turn + k) % count;
          id    = read_list[index];
          if (granted[id].issue <= next) begin
            granted[id].beats_left--;
            if (!granted[id].first_beat) begin
              granted[id].first_beat = 1'b1;
              granted[id].desc_due   = next + 1;
              desc_list.push_back(id);
            end
            if (granted[id].beats_left == 0) begin
              granted[id].data_done = next;
              read_list.delete(index);
            end
            read_turn = index + 1;
            break;
          end
        end
      end

      // Descriptor info, one per cycle, the earliest due first. A
      // retransmission's descriptor takes a cycle left free.
      desc_valid <= 1'b0;
      begin
        int     chosen;
        longint best;
        chosen = -1;
        best   = 0;
        foreach (desc_list[i]) begin
          if (granted[desc_list[i]].desc_due <= next
              && (chosen < 0 || granted[desc_list[i]].desc_due < best)) begin
            chosen = i;
            best   = granted[desc_list[i]].desc_due;
          end
        end
        if (chosen >= 0) begin
          longint     id;
          desc_info_t info;
          id                    = desc_list[chosen];
          info.port             = PortW'(granted[id].port);
          info.kind             = KindData;
          info.stream           = StreamW'(granted[id].stream);
          info.path             = PathW'(granted[id].path);
          info.length           = LenW'(granted[id].payload);
          granted[id].desc_time = next;
          desc_valid <= 1'b1;
          desc       <= info;
          desc_list.delete(chosen);
          desc_len_q[granted[id].stream].push_back(granted[id].payload + granted[id].header);
          desc_time_q[granted[id].stream].push_back(next);
          desc_slot[granted[id].stream]  = granted[id].slot;
          desc_bytes[granted[id].stream] = granted[id].payload + granted[id].header;
        end else if (retx_desc_q.size() != 0) begin
          retx_frame_t retx;
          desc_info_t  info;
          retx        = retx_desc_q.pop_front();
          info.port   = PortW'(retx.port);
          info.kind   = frame_kind_e'(retx.kind);
          info.stream = StreamW'(retx.stream);
          info.path   = PathW'(0);
          info.length = LenW'(retx.frame - 74);
          desc_valid <= 1'b1;
          desc       <= info;
        end
      end

      // Framers: a waiting retransmission goes first, then the next granted
      // frame once its descriptor is in, its data has arrived and the
      // previous frame has left at 32 bytes per cycle, with random MAC
      // stalls
      for (int p = 0; p < NumPorts; p++) begin
        depart_valid[p] <= 1'b0;
        if (port_free[p] <= next && retx_q[p].size() != 0) begin
          retx_frame_t retx;
          depart_t     item;
          retx          = retx_q[p].pop_front();
          item          = '0;
          item.port     = PortW'(p);
          item.kind     = frame_kind_e'(retx.kind);
          item.stream   = StreamW'(retx.stream);
          item.time_low = 32'(next);
          item.bytes    = LenW'(retx.frame);
          depart_valid[p] <= 1'b1;
          depart[p]       <= item;
          port_free[p] = next + (retx.frame + PortBytes - 1) / PortBytes;
          retx_departures++;
        end else if (port_free[p] <= next && port_q[p].size() != 0) begin
          longint id;
          id = port_q[p][0];
          if (granted[id].desc_time >= 0 && granted[id].desc_time + FramerLatency <= next
              && granted[id].data_done >= 0 && granted[id].data_done <= next) begin
            granted_t frame;
            depart_t  item;
            longint   bytes;
            frame = granted[id];
            void'(port_q[p].pop_front());
            granted.delete(id);
            bytes         = frame.payload + frame.header;
            item          = '0;
            item.port     = PortW'(p);
            item.kind     = frame.parity ? KindParity : KindData;
            item.stream   = StreamW'(frame.stream);
            item.path     = PathW'(frame.path);
            item.in_group = frame.member;
            item.slot     = frame.slot[0];
            item.time_low = 32'(next);
            item.bytes    = LenW'(bytes);
            charge_q[frame.path].push_back('{bytes: bytes, parity: frame.parity});
            if (frame.member) group[frame.stream][frame.slot].outstanding--;
            if (frame.parity) begin
              parity_departures++;
              parity_dep_count[frame.stream]++;
              if (frame.group_last) begin
                done_entry_t done;
                done.due    = next + (bytes + PortBytes - 1) / PortBytes + 1;
                done.stream = frame.stream;
                done.slot   = frame.slot;
                done.count  = frame.group_count;
                done.length = bytes;
                done_q[p].push_back(done);
              end
            end
            depart_valid[p] <= 1'b1;
            depart[p]       <= item;
            if (trace_stream >= 0 && p == port_of(trace_stream)) begin
              $display("trace %0d: port %0d starts stream %0d, %0d bytes", next, p, frame.stream,
                       bytes);
            end
            port_free[p] = next + (bytes + PortBytes - 1) / PortBytes;
            if (rnd_range(0, 99) < mac_stall_pct) port_free[p] += rnd_range(1, 4);
            on_departure(frame.stream, bytes, next, p);
            on_path_depart(frame.path, bytes, next);
            dep_path_bytes[frame.path] += frame.parity ? 0 : bytes;
            if (!frame.parity) dep_slot_bytes[frame.stream][frame.slot] += bytes;
            if (!frame.parity && rnd_range(0, 99) < longint'(retx_pct)) begin
              retx_frame_t retx;
              retx.port   = p;
              retx.stream = int'(rnd_range(0, longint'(NumStreams) - 1));
              retx.frame  = rnd_range(74, 1600);
              retx.kind   = (rnd_range(0, 3) == 0) ? int'(KindProbe) : int'(KindRetx);
              retx_q[p].push_back(retx);
              retx_desc_q.push_back(retx);
            end
          end
        end
      end

      // Sendable notes: forced notes first, then commits round robin
      sendable_valid <= 1'b0;
      if (forced_q.size() != 0) begin
        note_entry_t note;
        note = forced_q.pop_front();
        if (note.drop) begin
          if (q_len[note.stream].size() != 0) begin
            void'(q_len[note.stream].pop_front());
            update_need(note.stream);
            sendable_valid   <= 1'b1;
            sendable.stream  <= StreamW'(note.stream);
            sendable.dropped <= 1'b1;
          end
        end else begin
          q_len[note.stream].push_back(longint'(st_packet[note.stream]) * 64);
          update_need(note.stream);
          sendable_valid   <= 1'b1;
          sendable.stream  <= StreamW'(note.stream);
          sendable.dropped <= 1'b0;
        end
      end else if (need_total != 0) begin
        for (int k = 0; k < NumStreams; k++) begin
          int s;
          s = (commit_pointer + k) % NumStreams;
          if (need[s]) begin
            longint length;
            length = rnd_range(src_min_len[s], (src_max_len[s] != 0) ? src_max_len[s]
                                                : longint'(st_packet[s]) * 64);
            q_len[s].push_back(length);
            update_need(s);
            sendable_valid   <= 1'b1;
            sendable.stream  <= StreamW'(s);
            sendable.dropped <= 1'b0;
            commit_pointer = s + 1;
            break;
          end
        end
      end

      // Configuration writes, one per cycle
      cfg_wr_valid <= 1'b0;
      if (cfg_q.size() != 0) begin
        cfg_entry_t entry;
        entry = cfg_q.pop_front();
        cfg_wr_valid <= 1'b1;
        cfg_wr.addr  <= entry.addr;
        cfg_wr.data  <= entry.data;
        apply_cfg_reference(entry, next);
      end

      // Mode commits with a random ready delay. The buffer manager holds
      // the new mode from the handshake on.
      if (mode_commit_valid && mode_commit_ready) begin
        int s;
        s = int'(mode_commit.stream);
        bm_path[s]   = int'(mode_commit.mode.path_a);
        bm_path_b[s] = int'(mode_commit.mode.path_b);
        bm_two[s]    = mode_commit.mode.two_path;
        bm_k[s]      = int'(mode_commit.mode.k);
        bm_r[s]      = int'(mode_commit.mode.r);
        bm_ipv6[s]   = (mode_commit.mode.ip_version == IpV6);
        bm_vlan[s]   = mode_commit.mode.vlan;
        mode_commits[s]++;

        // A taken commit closes the stream's open groups short
        for (int x = 0; x < 2; x++) if (group[s][x].open) close_group(s, x);
        mode_commit_valid <= 1'b0;
        mode_commit_ready <= 1'b0;
        void'(mode_q.pop_front());
      end else if (mode_commit_valid) begin
        if (mode_wait == 0) mode_commit_ready <= 1'b1;
        else mode_wait--;
      end else if (mode_q.size() != 0) begin
        mode_commit_t commit;
        int           s;
        s                      = mode_q[0];
        commit                 = '0;
        commit.stream          = StreamW'(s);
        commit.mode.ip_version = st_ipv6[s] ? IpV6 : IpV4;
        commit.mode.vlan       = st_vlan[s];
        commit.mode.path_a     = PathW'(st_path[s]);
        commit.mode.path_b     = PathW'(st_path_b[s]);
        commit.mode.two_path   = st_two[s];
        commit.mode.k          = KW'(st_k[s]);
        commit.mode.r          = RW'(st_r[s]);
        mode_commit_valid <= 1'b1;
        mode_commit       <= commit;
        mode_wait = int'(rnd_range(0, 2));
      end

      now_cycle = next;
    end
  end

  // The reference sees a configuration write in the cycle the DUT does
  task automatic apply_cfg_reference(input cfg_entry_t entry, input longint t);
    if (entry.addr >= RegStreamBase && entry.addr < RegStreamBase + 20'h2000
        && entry.addr[5:0] == StrRate) begin
      int s;
      s = int'(entry.addr[12:6]);
      if (entry.data == 0) begin
        ref_prev_valid[s] = 1'b1;
        ref_recip_prev[s] = ref_recip[s];
        ref_recip[s]      = 0;
        ref_rate_zero[s]  = 1'b1;
      end else begin
        ref_prev_valid[s] = !ref_rate_zero[s];
        ref_recip_prev[s] = ref_recip[s];
        ref_recip[s]      = reciprocal(entry.data);
        ref_rate_zero[s]  = 1'b0;
      end
      ref_write_time[s] = t;
    end
    if (entry.addr == RegPacerLead) lead = longint'(entry.data[15:0]);
  endtask

  // ========================================================================
  // Reset
  // ========================================================================

  task automatic apply_reset(input bit first_write, input cfg_entry_t write);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_stand_ins();
    time_in <= '0;
    now_cycle = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (first_write) begin
      cfg_wr_valid = 1'b1;
      cfg_wr.addr  = write.addr;
      cfg_wr.data  = write.data;
      apply_cfg_reference(write, 0);
    end
  endtask

  // ========================================================================
  // Run control
  // ========================================================================

  task automatic run_until_rates(input int streams[$], input longint limit);
    longint start;
    bit     done;
    start = now_cycle;
    done  = 1'b0;
    while (!done) begin
      #(10 * 1000);
      done = 1'b1;
      foreach (streams[i]) if (!rate_done[streams[i]]) done = 1'b0;
      if (now_cycle % 1_000_000 < 1000) $display("progress %0d", now_cycle);
      if (now_cycle - start > limit) begin
        error($sformatf(
              "watchdog: %0d cycles without %0d packets on every stream", limit, rate_packets));
        done = 1'b1;
      end
    end
  endtask

  task automatic run_until_departures(input int stream, input longint count, input longint limit);
    longint start;
    start = now_cycle;
    while (dep_count[stream] < count) begin
      #(10 * 100);
      if (now_cycle - start > limit) begin
        error($sformatf(
              "watchdog: stream %0d has %0d of %0d departures after %0d cycles",
              stream,
              dep_count[stream],
              count,
              limit
              ));
        break;
      end
    end
  endtask

  // ========================================================================
  // Reports
  // ========================================================================

  task automatic report_rates(input int streams[$]);
    real worst;
    int  worst_stream;
    worst        = 0.0;
    worst_stream = -1;
    foreach (streams[i]) begin
      real magnitude;
      magnitude = (rate_error[streams[i]] < 0.0) ? -rate_error[streams[i]] : rate_error[streams[i]];
      if (!rate_done[streams[i]]) begin
        error($sformatf("stream %0d has no mean rate over %0d packets", streams[i], rate_packets));
      end else if (magnitude >= worst) begin
        worst        = magnitude;
        worst_stream = streams[i];
      end
    end
    $display(
        "figure %s: rate over %0d packets, worst |error| %.6f %% (stream %0d, 0.01 %% over %0d)",
        test_name, rate_packets, worst * 100.0, worst_stream, RatePackets);
    if (rate_packets < RatePackets) begin
      $display("figure %s: fewer packets than the target's %0d, so the rate is not judged",
               test_name, RatePackets);
    end else if (worst > RateTolerance) begin
      error($sformatf("mean rate error %.6f %% above the 0.01 %% target", worst * 100.0));
    end
  endtask

  task automatic report_offsets();
    $display("figure %s: %0d departures, offset from ideal slot %0d to %0d cycles, %0d beyond 260",
             test_name, departures, offset_min, offset_max, misses);
    if (misses != 0) error($sformatf("%0d departures beyond 260 cycles of their slot", misses));
  endtask

  task automatic report_fetch();
    for (int p = 0; p < NumPorts; p++) begin
      $display("figure %s: port %0d fetched ahead at most %0d frames and %0d bytes (budget %0d)",
               test_name, p, fetch_max_frames[p], fetch_max_bytes[p], BufBytes);
    end
  endtask

  // Sources stop and every count of the fetch-ahead budget and of the path
  // reservations must return to zero
  task automatic check_drained(input int streams[$]);
    foreach (streams[i]) set_source(streams[i], 1'b0);
    wait_cycles(60_000);
    for (int p = 0; p < NumPorts; p++) begin
      if (u_pacer.u_fetch.bytes[p] != 0 || u_pacer.u_fetch.frames[p] != 0) begin
        error($sformatf(
              "port %0d holds %0d bytes in %0d frames after draining",
              p,
              u_pacer.u_fetch.bytes[p],
              u_pacer.u_fetch.frames[p]
              ));
      end
    end
    for (int p = 0; p < NumPaths; p++) begin
      if (u_pacer.u_fetch.reserved[p] != 0) begin
        error($sformatf(
              "path %0d holds %0d reserved bytes after draining", p, u_pacer.u_fetch.reserved[p]));
      end
    end
    $display("figure %s: budget and reservations empty after draining", test_name);

    // The streams stay enabled with nothing to send, which must close the
    // pacer's clock gate
    begin
      int open_cycles;
      open_cycles = 0;
      repeat (256) begin
        @(posedge clk);
        if (pacer_active) open_cycles++;
      end
      if (open_cycles != 0) begin
        error($sformatf("pacer active in %0d of 256 cycles after draining", open_cycles));
      end else begin
        $display("figure %s: pacer inactive for 256 cycles after draining", test_name);
      end
    end
  endtask

  // ========================================================================
  // Activity on the free-running clock
  // ========================================================================

  // Checked on the testbench clock, because the pacer's own assertions see
  // no edge while its gate is closed
  longint active_cycles;
  longint clocked_cycles;

  initial begin
    active_cycles  = 0;
    clocked_cycles = 0;
  end

  /* verilator lint_off SYNCASYNCNET */  // counted only out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      clocked_cycles++;
      if (pacer_active) active_cycles++;
      if (!pacer_active) begin
        if (cfg_wr_valid || sendable_valid || mode_commit_valid || grant_rsp_valid || desc_valid
            || group_close_valid || (|depart_valid) || (|parity_done_valid)) begin
          error("pacer inactive with an input valid");
        end
        if (u_pacer.u_recip.u_rate_ram.wr_en || u_pacer.u_recip.u_rate_ram.rd_en
            || u_pacer.u_sched.u_table.wr_en || u_pacer.u_sched.u_table.rd_en
            || u_pacer.u_wheel.u_head.wr_en || u_pacer.u_wheel.u_head.rd_en
            || u_pacer.u_wheel.u_entry.wr_en || u_pacer.u_wheel.u_entry.rd_en
            || u_pacer.u_ready.u_node.wr_en || u_pacer.u_ready.u_node.rd_en
            || u_pacer.u_split.u_value.wr_en || u_pacer.u_split.u_value.rd_en) begin
          error("pacer RAM enabled while the pacer is inactive");
        end
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  task automatic finish_test();
    string gate_mode;
    gate_mode = ungated ? "held open" : "gated";
    $display("figure %s: pacer clock %s, enabled in %0d of %0d cycles (%.1f %%)", test_name,
             gate_mode, active_cycles, clocked_cycles,
             100.0 * real'(active_cycles) / real'((clocked_cycles > 0) ? clocked_cycles : 1));
    $display("figure %s: %0d grant deadlines checked against the reference", test_name, deadlines);
    if (deadlines == 0) error("no grant deadline was checked");
    if (departure_log != 0) $fclose(departure_log);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  // ========================================================================
  // Tests
  // ========================================================================

  // Bytes per cycle that fill a port to the given load with these frames
  function automatic real port_share(input longint frame, input real load);
    real cycles;
    cycles = real'((frame + PortBytes - 1) / PortBytes) + 0.025 * real'(mac_stall_pct);
    return load * real'(frame) / cycles;
  endfunction

  task automatic start_streams(input int streams[$], input int backlog);
    foreach (streams[i]) begin
      src_backlog[streams[i]] = backlog;
      src_min_len[streams[i]] = longint'(st_packet[streams[i]]) * 64;
      set_source(streams[i], 1'b1);
    end
  endtask

  task automatic test_one_stream();
    int streams[$];
    streams = '{0};
    setup_path(0, 0, 32.0, 65536);
    setup_stream(0, 0, 128, 1'b1, 1'b1);
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    set_rate(0, port_share(max_frame(0), 0.9));
    run_until_rates(streams, 8_000_000);
    report_offsets();
    report_rates(streams);
  endtask

  // Four streams per port at equal rates near full load. Port 0 carries
  // IPv6 with 802.1Q and port 1 IPv4, 4 KB payloads.
  task automatic test_eight_streams();
    int streams[$];
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    for (int s = 0; s < 8; s++) begin
      setup_stream(s, s / 2, 64, s < 4, s < 4);
      streams.push_back(s);
    end
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    for (int s = 0; s < 8; s++) set_rate(s, port_share(max_frame(s), 0.9) / 4.0);
    run_until_rates(streams, 12_000_000);
    report_offsets();
    report_rates(streams);
  endtask

  // Four streams per port at different rates and frame sizes, so their
  // phases drift through each other
  task automatic test_drift();
    int  streams[$];
    real weight [4];
    int  segment[4];
    weight  = '{0.31, 0.27, 0.23, 0.19};
    segment = '{128, 96, 64, 48};
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    for (int s = 0; s < 8; s++) begin
      setup_stream(s, s / 2, segment[s%4], s[0], s[1]);
      streams.push_back(s);
    end
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    for (int s = 0; s < 8; s++) begin
      set_rate(s, weight[s%4] * port_share(max_frame(s), 0.9));
    end
    run_until_rates(streams, 12_000_000);
    report_offsets();
    report_rates(streams);
  endtask

  // 32 streams per port on eight paths, 2 KB payloads. Rates are spread
  // by up to a fifth around the mean so phases drift.
  task automatic test_many_streams(input longint packets, input real load, input real spread);
    int  streams[$];
    real share;
    rate_packets = packets;
    $display(
        "figure %s: read channel %s", test_name,
        read_channel ? "valid on 90 % of cycles, latency 26 to 52 cycles, beats interleaved" : "in order, latency 26 to 42 cycles");
    for (int p = 0; p < 8; p++) setup_path(p, p / 4, 32.0, 65536);
    for (int s = 0; s < 64; s++) begin
      setup_stream(s, s / 8, 32, 1'b1, 1'b1);
      streams.push_back(s);
    end
    wait_config();
    start_streams(streams, 3);
    wait_cycles(64);
    share = port_share(max_frame(0), load) / 32.0;
    for (int s = 0; s < 64; s++) begin
      real factor;
      factor = 1.0 + spread * (real'(s % 8) - 3.5) / 3.5;
      set_rate(s, share * factor);
    end
    run_until_rates(streams, 40_000_000);
    report_offsets();
    report_rates(streams);
    report_fetch();
  endtask

  // RATE written while the stream's frame is on the wire, for a slow and a
  // fast stream
  task automatic test_rate_change();
    int     streams [$];
    longint written;
    streams = '{0, 4};
    setup_path(0, 0, 32.0, 65536);
    setup_path(2, 1, 32.0, 65536);
    setup_stream(0, 0, 128, 1'b0, 1'b0);
    setup_stream(4, 2, 128, 1'b1, 1'b0);
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    set_rate(0, 4.0);
    set_rate(4, 24.0);
    run_until_departures(0, 50, 400_000);

    // Slow stream: write 100 cycles into one of its frames
    wait_data_departure(0);
    wait_cycles(100);
    written = now_cycle;
    set_rate(0, 9.0);
    for (int s = 0; s < 8; s++) seg_n[s] = 0;
    $display("figure %s: stream 0 RATE 4 -> 9 bytes per cycle written at %0d, on the wire",
             test_name, written);

    // Fast stream: the next descriptor may return while the write is
    // still in the reciprocal unit, and either value is then accepted
    wait_data_departure(1);
    wait_cycles(30);
    set_rate(4, 20.0);
    run_until_departures(0, 50 + 1200, 2_000_000);
    $display(
        "figure %s: stream 0 over 1200 departures after the change %.6f bytes per cycle (set 9)",
        test_name, seg_bytes[0] / real'(last_dep[0] - seg_first[0]));
    run_until_departures(4, 1300, 2_000_000);

    // Mode change in traffic: frame lengths follow the granted mode. A frame
    // picked under the old mode may be granted 24 bytes longer.
    budget_exact = 1'b0;
    budget_slack = 24 * jsn_pacer_pkg::FetchFrames;
    setup_stream(0, 0, 128, 1'b1, 1'b1);
    run_until_departures(0, 1400, 1_000_000);

    // RATE 0 stops the stream at its next release, and a new rate starts it
    begin
      longint stopped;
      set_rate(4, 0.0);
      wait_cycles(2000);
      stopped = dep_count[4];
      wait_cycles(20_000);
      if (dep_count[4] != stopped) begin
        error($sformatf("stream 4 made %0d departures after RATE 0", dep_count[4] - stopped));
      end
      set_rate(4, 16.0);
      run_until_departures(4, stopped + 200, 1_000_000);
      $display("figure %s: stream 4 stopped by RATE 0 after %0d departures and restarted",
               test_name, stopped);
    end
  endtask

  // Idle and restart: stream 0 stops and restarts late (placement) and
  // early (kept schedule), and loses its only packet to a drop-oldest
  // while its grant is in flight
  task automatic test_restart();
    int streams[$];
    streams = '{0, 1, 2, 3, 4};
    setup_path(0, 0, 32.0, 65536);
    setup_path(1, 0, 32.0, 65536);
    setup_path(2, 1, 32.0, 65536);
    for (int s = 0; s < 4; s++) setup_stream(s, s / 2, 64, 1'b0, 1'b1);
    setup_stream(4, 2, 128, 1'b1, 1'b0);
    wait_config();
    start_streams(streams, 3);
    wait_cycles(64);
    for (int s = 0; s < 4; s++) set_rate(s, 5.0 + real'(s));

    // Stream 4 has a gap of about four wheel turns
    set_rate(4, 0.5);
    run_until_departures(0, 200, 1_000_000);

    // Long idle: the next ideal time passes, so the schedule restarts
    set_source(0, 1'b0);
    wait_cycles(30_000);
    if (restarts != 5) error($sformatf("%0d starts before the idle, expected 5", restarts));
    set_source(0, 1'b1);
    run_until_departures(0, 400, 1_000_000);
    if (restarts != 6) error($sformatf("%0d starts after a long idle, expected 6", restarts));

    // Short idle: the next packet commits before the ideal time
    set_source(0, 1'b0);
    while (q_len[0].size() != 0) @(posedge clk);
    while (u_pacer.state[0] != jsn_pacer_pkg::StIdle) @(posedge clk);
    forced_q.push_back(note_entry_t'{stream: 0, drop: 1'b0});
    set_source(0, 1'b1);
    run_until_departures(0, 500, 1_000_000);
    if (keeps == 0) error("a commit before the ideal time did not keep the schedule");

    // Drop of the only packet while its grant is in flight
    set_source(0, 1'b0);
    while (q_len[0].size() != 0) @(posedge clk);
    while (u_pacer.state[0] != jsn_pacer_pkg::StIdle) @(posedge clk);
    forced_q.push_back(note_entry_t'{stream: 0, drop: 1'b0});
    while (!(grant_req_valid && grant_req_ready && grant_req.stream == 0)) @(posedge clk);
    forced_q.push_back(note_entry_t'{stream: 0, drop: 1'b1});
    wait_cycles(2000);
    if (grant_empties == 0) error("the drop did not race the grant");
    set_source(0, 1'b1);
    run_until_departures(0, 600, 1_000_000);

    $display("figure %s: %0d placed starts, %0d kept, %0d empty grants, %0d close placements",
             test_name, restarts, keeps, grant_empties, place_conflicts);
    $display("figure %s: stream 4 with a gap of %0d cycles made %0d departures", test_name,
             longint'((real'(max_frame(4)) / 0.5)), dep_count[4]);
    if (dep_count[4] < 20) error("the stream beyond the wheel horizon stalled");
    report_offsets();
  endtask

  // The unit idles with its gate closed for many wheel turns. The stream
  // then starts again, and its placement and departures must follow the
  // cycle counter rather than the wheel position of the last clocked cycle.
  task automatic test_idle_wake();
    int     streams[$];
    longint idle_cycles;
    longint idle_active;
    streams = '{0};
    setup_path(0, 0, 32.0, 65536);
    setup_stream(0, 0, 128, 1'b1, 1'b1);
    wait_config();
    start_streams(streams, 3);
    wait_cycles(64);
    set_rate(0, 8.0);
    for (longint round = 0; round < 3; round++) begin
      run_until_departures(0, 100 * (round + 1), 1_000_000);
      set_source(0, 1'b0);
      while (q_len[0].size() != 0) @(posedge clk);
      while (u_pacer.state[0] != jsn_pacer_pkg::StIdle) @(posedge clk);
      wait_cycles(1000);
      idle_cycles = 100_000 + 7_919 * round;
      idle_active = active_cycles;
      wait_cycles(idle_cycles);
      idle_active = active_cycles - idle_active;
      $display("figure %s: pacer clocked in %0d of %0d idle cycles", test_name, idle_active,
               idle_cycles);
      if (idle_active != 0) error("pacer clocked while the block was idle");
      set_source(0, 1'b1);
    end
    run_until_departures(0, 400, 1_000_000);
    $display("figure %s: %0d placed starts, %0d kept", test_name, restarts, keeps);
    report_offsets();
  endtask

  // Path 0 carries more than its bucket allows. Path 1 on the same port is
  // within its rate and keeps its pacing. Path 3 checks the retransmit
  // share of its bucket.
  task automatic test_bucket();
    int streams[$];
    real bucket_rate;
    real measured;
    real retx_expected;
    int retx_before;
    int main_before;
    streams   = '{0, 1, 2};
    bucket_rate = 12.0;
    setup_path(0, 0, bucket_rate, 40000);
    setup_path(1, 0, 32.0, 65536);
    setup_path(3, 1, 8.0, 16000);
    write_cfg(path_reg(3, PathRetxFrac), 32'h4000);
    setup_stream(0, 0, 128, 1'b1, 1'b1);
    setup_stream(1, 0, 64, 1'b0, 1'b0);
    setup_stream(2, 1, 128, 1'b0, 1'b1);
    wait_config();
    check_offsets[0] = 1'b0;
    check_offsets[1] = 1'b0;
    start_streams(streams, 4);

    // Let the bucket fill so the first burst meets the depth
    wait_cycles(5000);
    set_rate(0, 10.0);
    set_rate(1, 10.0);
    set_rate(2, 6.0);
    run_until_departures(1, 500, 4_000_000);

    // Pause path 0 until its bucket is full again, then burst
    set_source(0, 1'b0);
    set_source(1, 1'b0);
    wait_cycles(8000);
    set_source(0, 1'b1);
    set_source(1, 1'b1);
    run_until_departures(1, 1500, 4_000_000);
    run_until_departures(2, 1500, 4_000_000);
    measured = pa_total[0] / (pa_last_time[0] - pa_first_time[0]);
    $display(
        "figure %s: path 0 granted %.3f for a rate of %.3f, worst excess over the bound %.1f bytes",
        test_name, measured, bucket_rate, pa_excess[0]);
    $display("figure %s: path 0 worst excess over the bound at departures %.1f bytes", test_name,
             pd_excess[0]);
    if (pa_excess[0] > 0.0) error("path 0 exceeded its bucket");
    if (pd_excess[0] > 0.0) error("path 0 exceeded its bucket at its departures");
    if (pa_excess[0] < -9000.0) error("path 0 never came within a frame of its bucket bound");
    if (measured < 0.9 * bucket_rate) error("path 0 used less than 90 % of its rate");
    if (pa_excess[1] > 0.0) error("path 1 exceeded its bucket");
    if (pd_excess[1] > 0.0) error("path 1 exceeded its bucket at its departures");

    // Retransmit share: a quarter of 8 bytes per cycle, up to the depth
    retx_expected = 2.0 * real'(now_cycle);
    if (retx_expected > 16000.0) retx_expected = 16000.0;
    if (int'(retx_tokens[3]) < 15000 || int'(retx_tokens[3]) > 16000) begin
      error($sformatf("path 3 retransmit tokens %0d, expected %.0f", retx_tokens[3], retx_expected
            ));
    end
    retx_before = int'(retx_tokens[3]);
    main_before = int'(path_tokens[3]);
    @(posedge clk);
    retx_claim_valid  <= 1'b1;
    retx_claim.path   <= PathW'(3);
    retx_claim.bytes  <= LenW'(5000);
    @(posedge clk);
    retx_claim_valid  <= 1'b0;
    retx_charge_valid <= 1'b1;
    retx_charge.path  <= PathW'(3);
    retx_charge.bytes <= LenW'(5000);
    @(posedge clk);
    retx_charge_valid <= 1'b0;
    wait_cycles(8);
    if (int'(retx_tokens[3]) > retx_before - 5000 + 40
        || int'(retx_tokens[3]) < retx_before - 5000) begin
      error($sformatf(
            "path 3 retransmit tokens %0d after a 5000-byte charge from %0d",
            retx_tokens[3],
            retx_before
            ));
    end
    if (int'(path_tokens[3]) > main_before - 5000 + 160) begin
      error(
          $sformatf(
          "path 3 tokens %0d after a 5000-byte retransmission from %0d", path_tokens[3], main_before
          ));
    end
    $display("figure %s: path 3 retransmit tokens %0d then %0d after a 5000-byte charge",
             test_name, retx_before, retx_tokens[3]);
    report_offsets();
  endtask

  // SEGMENT lowered from 128 to 21 units while the ring still holds 8 KB
  // packets, so the buffer manager's bound stays at 128. The path is slower
  // than the stream, and the stream starts twice on a full bucket.
  task automatic test_segment_bound();
    int streams[$];
    streams = '{0};
    setup_path(0, 0, 3.3054, 8948);
    setup_stream(0, 0, 21, 1'b0, 1'b0);
    st_packet[0] = 128;
    wait_config();
    check_offsets[0] = 1'b0;
    wait_cycles(4000);
    start_streams(streams, 4);
    wait_cycles(64);
    set_rate(0, 20.0);
    run_until_departures(0, 20, 2_000_000);
    set_source(0, 1'b0);
    wait_cycles(8000);
    set_source(0, 1'b1);
    run_until_departures(0, 40, 2_000_000);
    $display("figure %s: path 0 worst excess over the bound %.1f bytes, at departures %.1f bytes",
             test_name, pa_excess[0], pd_excess[0]);
    if (pa_excess[0] > 0.0) error("path 0 exceeded its bucket");
    if (pd_excess[0] > 0.0) error("path 0 exceeded its bucket at its departures");
  endtask

  // Reset in mid-traffic, then a RATE write in the first cycle after reset
  task automatic test_reset();
    int         streams[$];
    cfg_entry_t write;
    streams = '{0, 1, 4, 5};
    setup_path(0, 0, 32.0, 65536);
    setup_path(2, 1, 32.0, 65536);
    foreach (streams[i]) setup_stream(streams[i], streams[i] < 4 ? 0 : 2, 128, 1'b1, 1'b1);
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    foreach (streams[i]) set_rate(streams[i], 7.0);
    run_until_departures(0, 40, 1_000_000);
    wait_data_departure(0);
    wait_cycles(rnd_range(1, 200));
    $display("figure %s: reset at cycle %0d with grants and descriptors in flight", test_name,
             now_cycle);

    write.addr = stream_reg(StreamW'(0), StrRate);
    write.data = 32'(uint_t'(11.5 * 16777216.0));
    st_rate[0] = write.data;
    apply_reset(1'b1, write);
    clear_measurements();
    @(posedge clk);
    cfg_wr_valid <= 1'b0;

    setup_path(0, 0, 32.0, 65536);
    setup_path(2, 1, 32.0, 65536);
    foreach (streams[i]) setup_stream(streams[i], streams[i] < 4 ? 0 : 2, 128, 1'b1, 1'b1);
    wait_config();
    start_streams(streams, 4);
    for (int i = 1; i < streams.size(); i++) set_rate(streams[i], 7.0);
    for (int s = 0; s < NumStreams; s++) rate_done[s] = 1'b0;
    run_until_departures(0, 1000, 2_000_000);
    $display("figure %s: stream 0 after reset at %.4f bytes per cycle (first-cycle write 11.5)",
             test_name, seg_bytes[0] / real'(last_dep[0] - seg_first[0]));
    if (seg_bytes[0] / real'(last_dep[0] - seg_first[0]) < 11.4
        || seg_bytes[0] / real'(last_dep[0] - seg_first[0]) > 11.6) begin
      error("the RATE write in the first cycle after reset did not take effect");
    end
    report_offsets();
  endtask

  // Short frames: 1,408-byte payloads on port 0 and 256-byte payloads on
  // port 1, four streams each at 90 % of the port
  task automatic test_short_frames();
    int streams[$];
    rate_packets = 3000;
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    for (int s = 0; s < 8; s++) begin
      setup_stream(s, s / 2, (s < 4) ? 22 : 4, 1'b0, 1'b0);
      streams.push_back(s);
    end
    wait_config();
    start_streams(streams, 4);
    wait_cycles(64);
    for (int s = 0; s < 8; s++) set_rate(s, port_share(max_frame(s), 0.9) / 4.0);
    run_until_rates(streams, 12_000_000);
    report_offsets();
    report_rates(streams);
    report_fetch();
    if (fetch_max_frames[1] < 3) begin
      error($sformatf("port 1 fetched at most %0d short frames ahead", fetch_max_frames[1]));
    end
    check_drained(streams);
  endtask

  // Retransmissions and probes leave between data frames after 20 % of
  // them, with their own descriptors, and must not move the budget
  task automatic test_retx_departure();
    int streams[$];
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    for (int s = 0; s < 8; s++) begin
      setup_stream(s, s / 2, 32, 1'b1, s[0]);
      streams.push_back(s);
    end
    wait_config();
    retx_pct = 20;
    start_streams(streams, 4);
    wait_cycles(64);
    for (int s = 0; s < 8; s++) set_rate(s, port_share(max_frame(s), 0.7) / 4.0);
    run_until_departures(0, 2000, 4_000_000);
    $display("figure %s: %0d retransmissions and probes left between data frames", test_name,
             retx_departures);
    if (retx_departures < 1000) error("too few retransmissions were sent");
    report_offsets();
    report_fetch();
    check_drained(streams);
  endtask

  // Streams 0 and 2 move between paths 0 and 1 at a quarter of their grant
  // requests, so the commit often lands between pick and grant. Both paths
  // are loaded past their rate.
  task automatic test_mode_race();
    int  streams[$];
    real rate;
    streams = '{0, 1, 2, 3};
    rate    = 10.0;
    setup_path(0, 0, rate, 20000);
    setup_path(1, 0, rate, 20000);
    for (int s = 0; s < 4; s++) begin
      setup_stream(s, s / 2, 32, 1'b0, 1'b1);
      check_offsets[s] = 1'b0;
    end
    wait_config();
    race_paths   = '{0, 1};
    race_commits = 1'b1;
    start_streams(streams, 4);
    wait_cycles(64);
    for (int s = 0; s < 4; s++) set_rate(s, 6.0);
    run_until_departures(1, 3000, 8_000_000);
    run_until_departures(3, 3000, 8_000_000);
    race_commits = 1'b0;
    for (int p = 0; p < 2; p++) begin
      $display(
          "figure %s: path %0d granted %.3f for a rate of %.1f, worst excess %.1f bytes at grants, %.1f at departures",
          test_name, p, pa_total[p] / (pa_last_time[p] - pa_first_time[p]), rate, pa_excess[p],
          pd_excess[p]);
      if (pa_excess[p] > 0.0) error($sformatf("path %0d exceeded its bucket at its grants", p));
      if (pd_excess[p] > 0.0) error($sformatf("path %0d exceeded its bucket at its departures", p));
    end
    $display("figure %s: %0d requests answered stale after a path change", test_name, mode_races);
    if (mode_races < 20) error("too few path changes landed between pick and grant");
    check_drained(streams);
  endtask

  // Every owed parity frame has been granted and sent, and no group is open
  task automatic check_groups_done(input int streams[$]);
    foreach (streams[i]) begin
      for (int x = 0; x < 2; x++) begin
        group_t g;
        g = group[streams[i]][x];
        if (g.open || g.owed != 0 || g.pending) begin
          error($sformatf(
                "stream %0d slot %0d left with a group open %0d, %0d owed, done pending %0d",
                streams[i],
                x,
                g.open,
                g.owed,
                g.pending
                ));
        end
        if (credit_q[streams[i]][x].size() != 0) begin
          error($sformatf("stream %0d slot %0d has a parity done with no correction", streams[i], x
                ));
        end
      end
    end
  endtask

  task automatic report_parity();
    $display(
        "figure %s: %0d groups closed, %0d parity grants, %0d parity departures, %0d corrections (%0d bytes)",
        test_name, group_closes, parity_grants, parity_departures, credits, credit_bytes);
    $display("figure %s: %0d holds for parity done, %0d requeues, %0d wait answers, %0d retries",
             test_name, holds, requeues, waits_answered, wait_retries);
  endtask

  // Four single-path streams with parity groups of different k and r and
  // payloads of 64 bytes up to the segment, so parity frames are often
  // shorter than the length they were paced at
  task automatic test_parity_groups();
    int streams[$];
    int k      [4];
    int r      [4];
    k = '{4, 8, 3, 1};
    r = '{2, 1, 4, 1};
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    for (int s = 0; s < 4; s++) begin
      set_groups(s, k[s], r[s]);
      setup_stream(s, s, 32, s[0], s[1]);
      streams.push_back(s);
    end
    wait_config();
    start_streams(streams, 4);
    foreach (streams[i]) src_min_len[streams[i]] = 64;
    wait_cycles(64);
    for (int s = 0; s < 4; s++) set_rate(s, port_share(max_frame(s), 0.7) / 2.0);
    for (int s = 0; s < 4; s++) run_until_departures(s, 2500, 4_000_000);
    report_parity();
    report_offsets();
    for (int p = 0; p < 4; p++) begin
      if (pa_excess[p] > 0.0) error($sformatf("path %0d exceeded its bucket at its grants", p));
      if (pd_excess[p] > 0.0) error($sformatf("path %0d exceeded its bucket at its departures", p));
    end
    if (parity_departures < 1000) error("too few parity frames were sent");
    if (credits == 0 || credit_bytes == 0) error("no parity length correction was applied");
    if (holds == 0) error("no data frame waited for its parity done");
    group_timeout = 50;
    check_drained(streams);
    check_groups_done(streams);
  endtask

  // A stream held by a path of 1.3122 bytes per cycle and a depth of 972,
  // with 704-byte segments, VLAN headers (782-byte maximum frame) and
  // groups of k = 2, r = 3. Payloads of at most 410 bytes keep the parity
  // frames at most 504 bytes, well below the 798 they are paced at.
  task automatic test_parity_charge();
    int  streams[$];
    real rate;
    streams = '{0};
    rate    = real'(32'h014F_EB01) / 16777216.0;
    setup_path(0, 0, rate, 972);
    set_groups(0, 2, 3);
    setup_stream(0, 0, 11, 1'b0, 1'b1);
    wait_config();
    check_offsets[0] = 1'b0;
    start_streams(streams, 4);
    src_min_len[0] = 64;
    src_max_len[0] = 410;
    wait_cycles(64);
    set_rate(0, 9.36);
    run_until_departures(0, 400, 4_000_000);
    report_parity();
    $display(
        "figure %s: path 0 worst excess over the bound %.1f bytes at grants, %.1f at departures",
        test_name, pa_excess[0], pd_excess[0]);
    $display("figure %s: %0d departure charges checked, %0d of parity frames", test_name,
             charges_checked, parity_charges_checked);
    if (pa_excess[0] > 0.0) error("path 0 exceeded its bucket at its grants");
    if (pd_excess[0] > 0.0) error("path 0 exceeded its bucket at its departures");
    if (pd_excess[0] < -800.0) error("path 0 never came within a frame of its bucket bound");
    if (parity_charges_checked < 200) error("too few parity frames were charged");
    check_drained(streams);
    check_groups_done(streams);
  endtask

  // RATE 0 on streams with parity groups, one of them on a path held by its
  // bucket. Groups closed before the write and groups closed after it by
  // the timeout still send their parity frames, no data frame leaves once
  // the frames fetched ahead are out, every group finishes, and a new rate
  // starts the streams again.
  task automatic test_zero_rate();
    int     streams     [$];
    longint data_stopped[NumStreams];
    longint parity_at   [NumStreams];
    longint data_after;
    streams = '{0, 2};
    setup_path(0, 0, 32.0, 65536);
    setup_path(1, 1, 3.0, 12000);
    set_groups(0, 8, 2);
    set_groups(2, 6, 4);
    setup_stream(0, 0, 32, 1'b0, 1'b0);
    setup_stream(2, 1, 16, 1'b1, 1'b0);
    wait_config();
    group_timeout = 50;
    start_streams(streams, 4);
    wait_cycles(64);
    set_rate(0, 8.0);
    set_rate(2, 2.5);
    for (int round = 0; round < 3; round++) begin
      run_until_departures(0, dep_count[0] + 200 + 37 * round, 4_000_000);
      run_until_departures(2, dep_count[2] + 60 + 7 * round, 4_000_000);
      foreach (streams[i]) begin
        parity_at[streams[i]] = parity_dep_count[streams[i]];
        check_offsets[streams[i]] = 1'b0;
        set_rate(streams[i], 0.0);
        wait_cycles(rnd_range(0, 300));
      end

      // Frames fetched ahead leave first, then only parity frames
      wait_cycles(4000);
      foreach (streams[i]) begin
        data_stopped[streams[i]] = dep_count[streams[i]] - parity_dep_count[streams[i]];
      end
      wait_cycles(60_000);
      foreach (streams[i]) begin
        int st;
        st = streams[i];
        data_after = dep_count[st] - parity_dep_count[st] - data_stopped[st];
        if (data_after != 0) error($sformatf("stream %0d sent %0d data frames at RATE 0", st, data_after));
        $display("figure %s: round %0d stream %0d sent %0d parity frames at RATE 0", test_name,
                 round, st, parity_dep_count[st] - parity_at[st]);
      end
      check_groups_done(streams);
      if (parity_dep_count[0] == parity_at[0] && parity_dep_count[2] == parity_at[2]) begin
        error("no parity frame left at RATE 0");
      end

      // A new rate starts the streams again
      set_rate(0, 8.0);
      set_rate(2, 2.5);
    end
    run_until_departures(0, dep_count[0] + 100, 4_000_000);
    run_until_departures(2, dep_count[2] + 30, 4_000_000);
    report_parity();
    for (int p = 0; p < 2; p++) begin
      if (pd_excess[p] > 0.0) error($sformatf("path %0d exceeded its bucket at its departures", p));
    end
  endtask

  // Groups of up to 32 close mostly by the timeout, at a random moment past
  // it, so some closes fall between a stream's pick and its grant and are
  // answered GrantWait. The sources stop with groups open, and the timeout
  // closes them with no packet left to send.
  task automatic test_parity_wait();
    int streams[$];
    streams = '{0, 1, 4, 5};
    for (int p = 0; p < 4; p++) setup_path(p, p / 2, 32.0, 65536);
    foreach (streams[i]) begin
      set_groups(streams[i], 32, (i < 2) ? 2 : 1);
      setup_stream(streams[i], streams[i] / 2, 9, 1'b0, 1'b1);
    end
    wait_config();
    group_timeout = 20;
    start_streams(streams, 3);
    foreach (streams[i]) src_min_len[streams[i]] = 256;
    wait_cycles(64);
    foreach (streams[i]) set_rate(streams[i], 2.0 + 0.25 * real'(i));
    foreach (streams[i]) run_until_departures(streams[i], 2000, 4_000_000);
    report_parity();
    report_offsets();
    if (waits_answered < 10) error("too few group closes raced a data grant");
    if (wait_retries < 10) error("too few frames were retried after a wait");
    check_drained(streams);
    check_groups_done(streams);
  endtask

  // Two-path streams. Stream 0 splits over paths 0 and 1, whose rates then
  // change, its accumulator is zeroed by a commit and its path B moves.
  // Stream 1 splits 3:1 over paths 2 and 3 with parity groups on both slots.
  // The slot of every data frame is checked against the accumulator model,
  // and the bytes of stream 1 per path against its rate ratio.
  task automatic test_two_path();
    int     streams[$];
    real    rate_a;
    real    rate_b;
    real    lag;
    real    bound;
    longint largest;
    streams = '{0, 1};
    setup_path(0, 0, 8.0, 65536);
    setup_path(1, 1, 8.0, 65536);
    setup_path(2, 0, 12.0, 65536);
    setup_path(3, 1, 4.0, 65536);
    set_two_path(0, 1);
    setup_stream(0, 0, 64, 1'b1, 1'b0);
    set_two_path(1, 3);
    set_groups(1, 4, 1);
    setup_stream(1, 2, 32, 1'b0, 1'b0);
    wait_config();
    start_streams(streams, 4);
    foreach (streams[i]) src_min_len[streams[i]] = 64;
    wait_cycles(64);
    set_rate(0, 6.0);
    set_rate(1, 6.0);
    run_until_departures(0, 1500, 4_000_000);

    // Path 1 doubles its rate, which moves the split of stream 0
    setup_path(1, 1, 16.0, 65536);
    run_until_departures(0, 2500, 4_000_000);

    // The same mode again zeroes the accumulator, then path B moves between
    // paths 1 and 3 at a quarter of the slot B requests
    mode_q.push_back(0);
    run_until_departures(0, 3000, 4_000_000);
    race_paths  = '{1, 3};
    race_path_b = 1'b1;
    run_until_departures(0, 4000, 4_000_000);
    race_path_b = 1'b0;
    run_until_departures(1, 4000, 4_000_000);
    group_timeout = 50;
    check_drained(streams);
    check_groups_done(streams);

    // Bytes per path follow the rates to within the accumulator's bound of
    // one frame times the larger rate
    rate_a  = real'(pa_rate[2]) / 16777216.0;
    rate_b  = real'(pa_rate[3]) / 16777216.0;
    largest = max_frame(1);
    lag     = real'(dep_slot_bytes[1][0]) / rate_a - real'(dep_slot_bytes[1][1]) / rate_b;
    bound   = real'(largest) * (rate_a > rate_b ? rate_a : rate_b) / (rate_a * rate_b);
    $display(
        "figure %s: stream 1 sent %0d data bytes on path 2 and %0d on path 3, ratio %.4f for rates %.1f:%.1f",
        test_name, dep_slot_bytes[1][0], dep_slot_bytes[1][1],
        real'(dep_slot_bytes[1][0]) / real'(dep_slot_bytes[1][1]), rate_a, rate_b);
    $display("figure %s: stream 1 byte lag %.1f cycles of path rate, bound %.1f", test_name, lag,
             bound);
    if (lag > bound || lag < -bound) error("stream 1 bytes per path outside the rate ratio bound");
    $display("figure %s: stream 0 sent %0d data bytes on slot A and %0d on slot B", test_name,
             dep_slot_bytes[0][0], dep_slot_bytes[0][1]);
    $display("figure %s: %0d descriptors of two-path streams updated the accumulator model",
             test_name, split_checked);
    $display("figure %s: %0d requests answered stale", test_name, mode_races);
    report_parity();
    report_offsets();
    if (split_checked < 4000) error("too few accumulator updates");
    if (mode_races < 5) error("too few slot B moves landed between pick and grant");
    if (dep_slot_bytes[0][1] == 0 || dep_slot_bytes[1][1] == 0) error("path B never used");
  endtask

  // ========================================================================
  // Main
  // ========================================================================

  initial begin
    cfg_entry_t none;
    none        = '{default: '0};
    time_in     = '0;
    retx_charge = '0;
    retx_claim  = '0;
    cfg_wr      = '0;
    sendable    = '0;
    mode_commit = '0;
    grant_rsp   = '0;
    desc        = '0;
    errors      = 0;
    for (int p = 0; p < NumPorts; p++) begin
      depart[p]      = '0;
      parity_done[p] = '0;
    end
    group_close   = '0;
    group_timeout = 0;
    rate_sample  = '0;
    budget_exact = 1'b1;
    budget_slack = 0;
    read_channel = 1'b0;
    retx_pct     = 0;
    race_commits = 1'b0;
    race_path_b  = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      st_rate[s]    = 0;
      st_segment[s] = 128;
      st_packet[s]  = 128;
      st_ipv6[s]    = 1'b0;
      st_vlan[s]    = 1'b0;
      st_path[s]    = 0;
      st_path_b[s]  = 0;
      st_two[s]     = 1'b0;
      st_k[s]       = 0;
      st_r[s]       = 0;
      src_backlog[s] = 0;
      src_min_len[s] = 64;
      src_max_len[s] = 0;
    end
    for (int p = 0; p < NumPaths; p++) begin
      pa_rate[p]  = 0;
      pa_depth[p] = 0;
      pa_port[p]  = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_stream";
    if (!$value$plusargs("TRACE=%d", trace_stream)) trace_stream = -1;
    begin
      string log_name;
      if ($value$plusargs("DEPARTURE_LOG=%s", log_name)) begin
        departure_log = $fopen(log_name, "w");
        if (departure_log == 0) begin
          $display("ERROR cannot open departure log %s", log_name);
          $finish;
        end
      end
    end
    if (!$value$plusargs("DEPTH=%d", depth_setting)) depth_setting = 0;
    clear_measurements();
    apply_reset(1'b0, none);

    // A PACER_LEAD other than the reset value, for characterization
    if ($value$plusargs("LEAD=%d", lead_setting)) begin
      write_cfg(RegPacerLead, 32'(lead_setting));
      wait_config();
    end

    unique case (test_name)
      "one_stream":     test_one_stream();
      "eight_streams":  test_eight_streams();
      "drift":          test_drift();
      "many_streams":   test_many_streams(1500, 0.9, 0.0);
      "many_long":      test_many_streams(10000, 0.9, 0.0);
      "many_mixed":     test_many_streams(1500, 0.73, 0.2);
      "many_reads": begin
        read_channel = 1'b1;
        test_many_streams(1500, 0.61, 0.0);
      end
      "short_frames":   test_short_frames();
      "retx_departure": test_retx_departure();
      "mode_race":      test_mode_race();
      "rate_change":    test_rate_change();
      "restart":        test_restart();
      "idle_wake":      test_idle_wake();
      "bucket":         test_bucket();
      "parity_groups":  test_parity_groups();
      "parity_charge":  test_parity_charge();
      "parity_wait":    test_parity_wait();
      "zero_rate":      test_zero_rate();
      "two_path":       test_two_path();
      "segment_bound":  test_segment_bound();
      "reset":          test_reset();
      default:          error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
