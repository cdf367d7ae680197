// ==========================================================================
// jsn_pathrate.sv : path token buckets, retransmit shares and rate law
// ==========================================================================

module jsn_pathrate
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      path_debit_t  = jsn_pkg::path_debit_t,
    parameter type      rate_sample_t = jsn_pkg::rate_sample_t,
    parameter type      depart_t      = jsn_pkg::depart_t
) (
    input logic       clk,
    input logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // buckets refill by the cycle counter
    input time_t      time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       cfg_wr_valid_i,
    input cfg_write_t cfg_wr_i,

    // Bucket debits
    input logic        charge_valid_i,
    input path_debit_t charge_i,
    input logic        retx_charge_valid_i,
    input path_debit_t retx_charge_i,

    // Retransmit and probe budget claimed at the check, or released unused
    input logic                            retx_claim_valid_i,
    input path_debit_t                     retx_claim_i,
    input logic        [Cfg.num_ports-1:0] retx_release_i,

    // Departures, for the path charge of retransmissions and probes
    input logic    [Cfg.num_ports-1:0] depart_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // kind and path only
    input depart_t                     depart_i      [Cfg.num_ports],
    /* verilator lint_on UNUSEDSIGNAL */

    // Report samples for the rate law
    input logic         rate_sample_valid_i,
    input rate_sample_t rate_sample_i,

    // Path state
    output logic         [Cfg.num_paths-1:0][PortW-1:0] path_port_o,
    output logic         [Cfg.num_paths-1:0][TokenW-1:0] path_tokens_o,
    output logic         [Cfg.num_paths-1:0][ LenW-1:0] retx_tokens_o,
    output logic         [Cfg.num_paths-1:0][RateW-1:0] path_rate_o,
    output logic         [Cfg.num_paths-1:0][     31:0] path_srtt_o,
    output count_pulse_t                                count_o,
    output logic                                        active_o,
    output logic                                        stat_decrease_valid_o,
    output logic         [        PathW-1:0]            stat_decrease_path_o
);

  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned FracW = 24;
  localparam int unsigned DepthW = 32;
  localparam int unsigned FractionW = 16;
  localparam int unsigned ElapsedW = 16;
  localparam int unsigned ProductW = RateW + ElapsedW;
  localparam int unsigned LevelW = DepthW + FracW + 2;
  localparam int unsigned WholeW = LevelW - FracW;
  localparam int unsigned HeldW = LenW + 1 + $clog2(2 * NumPorts + 1);
  localparam int unsigned AvailW = TokenW + 1;
  localparam int unsigned RefreshW = PathIdxW + 1;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned RefreshRound = 2 * NumPaths;

  localparam logic [ElapsedW-1:0] ElapsedMax = '1;
  localparam logic [AvailW-1:0] AvailMax = '1;

  typedef enum logic [1:0] {
    OpRefresh,
    OpCharge,
    OpConfig
  } op_kind_e;

  typedef struct packed {
    logic                valid;
    op_kind_e            kind;
    logic                retx;
    logic                held;
    logic [PortW-1:0]    port;
    logic [PathIdxW-1:0] path;
    logic [LenW-1:0]     bytes;
  } op_t;

  // Configuration
  logic        [ NumPaths-1:0] port;
  logic        [    RateW-1:0] retx_rate           [NumPaths];
  logic        [   DepthW-1:0] depth               [NumPaths];
  logic        [FractionW-1:0] fraction            [NumPaths];
  logic        [ NumPaths-1:0] dirty;

  // Rate law
  logic        [    RateW-1:0] rate_now            [NumPaths];
  logic        [         31:0] srtt                [NumPaths];
  logic        [ NumPaths-1:0] rate_set;
  logic                        decrease;
  logic        [    PathW-1:0] decrease_path;
  logic                        law_busy;

  // Buckets, index 0 the path and 1 its retransmit share
  logic signed [   LevelW-1:0] level               [       2] [NumPaths];
  logic        [         31:0] last                [       2] [NumPaths];
  logic        [ NumPaths-1:0] full                [       2];
  logic        [ NumPaths-1:0] idle_refill         [       2];

  // Debit queues
  logic                        charge_out_valid;
  logic                        charge_take;
  path_debit_t                 charge_out;
  logic                        retx_out_valid;
  logic                        retx_take;
  path_debit_t                 retx_out;

  // Retransmit and probe bytes held on the path bucket from the check to
  // the departure, then as a debit until the bucket is charged
  logic        [ NumPorts-1:0] hold_valid;
  logic        [ PathIdxW-1:0] hold_path           [NumPorts];
  logic        [     LenW-1:0] hold_bytes          [NumPorts];
  logic        [ NumPorts-1:0] debit_valid;
  logic        [ NumPorts-1:0] debit_due;
  logic        [ PathIdxW-1:0] debit_path          [NumPorts];
  logic        [     LenW-1:0] debit_bytes         [NumPorts];
  logic        [ NumPorts-1:0] retx_depart;
  logic        [    PortW-1:0] claim_port;
  logic        [ PathIdxW-1:0] claim_path;
  logic                        debit_select;
  logic        [    PortW-1:0] debit_port;
  logic                        charge_in_ready;
  logic                        retx_in_ready;

  // Bytes left to the pacer on every path bucket
  logic        [   AvailW-1:0] available           [NumPaths];
  logic        [   AvailW-1:0] available_next      [NumPaths];
  logic                        tokens_stale;

  // Pipeline
  op_t                         select;
  op_t                         stage2;
  logic                        stage3_valid;
  op_kind_e                    stage3_kind;
  logic                        stage3_retx;
  logic                        stage3_held;
  logic        [    PortW-1:0] stage3_port;
  logic        [ PathIdxW-1:0] stage3_path;
  logic        [ NumPaths-1:0] stage3_bucket       [       2];
  logic signed [   LevelW-1:0] stage3_level;
  logic                        stage4_valid;
  op_kind_e                    stage4_kind;
  logic                        stage4_retx;
  logic                        stage4_held;
  logic        [    PortW-1:0] stage4_port;
  logic        [ PathIdxW-1:0] stage4_path;
  logic signed [   LevelW-1:0] stage4_level;
  logic        [ ProductW-1:0] stage4_product;
  logic signed [   LevelW-1:0] stage4_ceiling;
  logic signed [   LevelW-1:0] stage4_ceiling_less;
  logic signed [   LevelW-1:0] stage4_amount;
  logic                        forward;
  logic        [    RateW-1:0] multiplicand;
  logic        [ ElapsedW-1:0] multiplier;
  logic        [    RateW-1:0] stage2_multiplicand;
  logic        [ ElapsedW-1:0] stage2_multiplier;
  logic        [         31:0] elapsed;
  logic        [ RefreshW-1:0] refresh;
  logic                        dirty_valid;
  logic        [ PathIdxW-1:0] dirty_path;
  logic        [ ProductW-1:0] product;
  logic        [ ProductW-1:0] stage3_product;
  logic signed [   LevelW-1:0] ceiling;
  logic signed [   LevelW-1:0] ceiling_less;
  logic signed [   LevelW-1:0] amount;
  logic signed [   LevelW-1:0] filled;
  logic signed [   LevelW-1:0] drained;
  logic signed [   LevelW-1:0] next_level;

  // ========================================================================
  // Configuration
  // ========================================================================

  logic                        path_hit;
  logic        [ PathIdxW-1:0] cfg_path;
  logic        [          6:0] cfg_offset;

  assign path_hit   = cfg_wr_valid_i && (cfg_wr_i.addr[ApbAddrW-1:12] == RegPathBase[ApbAddrW-1:12])
                   && (int'(cfg_wr_i.addr[11:7]) < int'(NumPaths));
  assign cfg_path = PathIdxW'(cfg_wr_i.addr[11:7]);
  assign cfg_offset = cfg_wr_i.addr[6:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port <= '0;
      for (int unsigned path = 0; path < NumPaths; path++) begin
        depth[path]    <= '0;
        fraction[path] <= '0;
      end
    end else if (path_hit) begin
      unique case (cfg_offset)
        PathPort:     port[cfg_path] <= cfg_wr_i.data[0];
        PathDepth:    depth[cfg_path] <= cfg_wr_i.data;
        PathRetxFrac: fraction[cfg_path] <= cfg_wr_i.data[FractionW-1:0];
        default:      ;
      endcase
    end
  end

  // A rate or fraction write, or a new rate from the law, marks the
  // retransmit rate for recomputation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '0;
    end else begin
      dirty <= (dirty & ~((select.kind == OpConfig) ? (NumPaths'(1) << select.path) : '0))
             | ((path_hit && (cfg_offset == PathRate || cfg_offset == PathRetxFrac))
                ? (NumPaths'(1) << cfg_path) : '0)
             | rate_set;
    end
  end

  always_comb begin
    dirty_valid = |dirty;
    dirty_path  = '0;
    for (int path = int'(NumPaths) - 1; path >= 0; path--) begin
      if (dirty[path]) dirty_path = PathIdxW'(path);
    end
  end

  // ========================================================================
  // Rate law
  // ========================================================================

  jsn_pathrate_law #(
      .Cfg          (Cfg),
      .rate_sample_t(rate_sample_t)
  ) u_law (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_valid_i      (path_hit),
      .write_i            (cfg_wr_i),
      .rate_sample_valid_i(rate_sample_valid_i),
      .rate_sample_i      (rate_sample_i),
      .rate_now_o         (rate_now),
      .srtt_o             (srtt),
      .rate_set_o         (rate_set),
      .decrease_o         (decrease),
      .decrease_path_o    (decrease_path),
      .busy_o             (law_busy)
  );

  // ========================================================================
  // Debit queues
  // ========================================================================

  jsn_fifo #(
      .T    (path_debit_t),
      .DEPTH(FifoDepth)
  ) u_charge_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (charge_valid_i),
      .in_ready (charge_in_ready),
      .in_data  (charge_i),
      .out_valid(charge_out_valid),
      .out_ready(charge_take),
      .out_data (charge_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  jsn_fifo #(
      .T    (path_debit_t),
      .DEPTH(FifoDepth)
  ) u_retx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_charge_valid_i),
      .in_ready (retx_in_ready),
      .in_data  (retx_charge_i),
      .out_valid(retx_out_valid),
      .out_ready(retx_take),
      .out_data (retx_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ========================================================================
  // Retransmit and probe holds
  // ========================================================================

  // A retransmission or probe holds its bytes against the path's tokens
  // from the check of its budget, in the cycle after the check, so the
  // pacer never picks a data frame on the same bytes. Its departure turns
  // the hold into a debit of the path bucket, which keeps the bytes out of
  // the tokens until the bucket is charged. A check that grants nothing
  // releases its hold. The retransmit scheduler has at most one frame per
  // port from its check to its departure.
  assign claim_path = PathIdxW'(retx_claim_i.path);
  assign claim_port = port[claim_path];

  always_comb begin
    for (int unsigned port_index = 0; port_index < NumPorts; port_index++) begin
      retx_depart[port_index] = depart_valid_i[port_index]
          && (depart_i[port_index].kind == KindRetx || depart_i[port_index].kind == KindProbe);
    end
  end

  always_comb begin
    debit_select = 1'b0;
    debit_port   = '0;
    for (int port_index = int'(NumPorts) - 1; port_index >= 0; port_index--) begin
      if (debit_due[port_index]) begin
        debit_select = 1'b1;
        debit_port   = PortW'(port_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid  <= '0;
      debit_valid <= '0;
      debit_due   <= '0;
    end else begin
      for (int unsigned port_index = 0; port_index < NumPorts; port_index++) begin
        if (select.valid && select.held && select.port == PortW'(port_index)) begin
          debit_due[port_index] <= 1'b0;
        end
        if (stage4_valid && stage4_held && stage4_port == PortW'(port_index)) begin
          debit_valid[port_index] <= 1'b0;
        end
        if (retx_depart[port_index]) begin
          hold_valid[port_index]  <= 1'b0;
          debit_valid[port_index] <= 1'b1;
          debit_due[port_index]   <= 1'b1;
        end
        if (retx_release_i[port_index]) hold_valid[port_index] <= 1'b0;
        if (retx_claim_valid_i && claim_port == PortW'(port_index)) hold_valid[port_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retx_claim_valid_i) begin
      hold_path[claim_port]  <= claim_path;
      hold_bytes[claim_port] <= retx_claim_i.bytes;
    end
    for (int unsigned port_index = 0; port_index < NumPorts; port_index++) begin
      if (retx_depart[port_index]) begin
        debit_path[port_index]  <= hold_path[port_index];
        debit_bytes[port_index] <= hold_bytes[port_index];
      end
    end
  end

  // ========================================================================
  // Stage 1: one bucket operation per cycle
  // ========================================================================

  // A retransmission is charged to its share at the grant and to the path
  // bucket at its departure. Refreshes fill idle cycles in turn, so tokens
  // seen by the pacer lag by at most one round. A full bucket is skipped,
  // because its next operation caps the refill at the depth whatever the
  // elapsed time.
  always_comb begin
    logic [PathIdxW-1:0] path;
    logic                retx;
    select      = '0;
    charge_take = 1'b0;
    retx_take   = 1'b0;
    path        = '0;
    retx        = 1'b0;

    if (charge_out_valid) begin
      charge_take  = 1'b1;
      select.valid = 1'b1;
      select.kind  = OpCharge;
      path         = PathIdxW'(charge_out.path);
      select.bytes = charge_out.bytes;
    end else if (debit_select) begin
      select.valid = 1'b1;
      select.kind  = OpCharge;
      select.held  = 1'b1;
      select.port  = debit_port;
      path         = debit_path[debit_port];
      select.bytes = debit_bytes[debit_port];
    end else if (retx_out_valid) begin
      retx_take    = 1'b1;
      select.valid = 1'b1;
      select.kind  = OpCharge;
      path         = PathIdxW'(retx_out.path);
      retx         = 1'b1;
      select.bytes = retx_out.bytes;
    end else if (dirty_valid) begin
      select.valid = 1'b1;
      select.kind  = OpConfig;
      path         = dirty_path;
    end else begin
      select.valid = !full[refresh[0]][refresh[RefreshW-1:1]];
      select.kind  = OpRefresh;
      path         = refresh[RefreshW-1:1];
      retx         = refresh[0];
    end

    select.path = path;
    select.retx = retx;
  end

  assign elapsed = time_i.cycle - last[select.retx][select.path];

  // A bucket last refreshed at a zero rate may carry a time stamp from
  // before a closed clock gate. Its first operation at a new rate counts
  // at most one refresh round, which is what an open gate would have left.
  always_comb begin
    if (select.kind == OpConfig) begin
      multiplicand = rate_now[select.path];
      multiplier   = fraction[select.path];
    end else begin
      multiplicand = select.retx ? retx_rate[select.path] : rate_now[select.path];
      if (idle_refill[select.retx][select.path] && (elapsed > 32'(RefreshRound))) begin
        multiplier = ElapsedW'(RefreshRound);
      end else if (elapsed > 32'(ElapsedMax)) begin
        multiplier = ElapsedMax;
      end else begin
        multiplier = elapsed[ElapsedW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_refill[0] <= '1;
      idle_refill[1] <= '1;
    end else if (select.valid && (select.kind != OpConfig)) begin
      idle_refill[select.retx][select.path] <= (multiplicand == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh             <= '0;
      stage2              <= '0;
      stage2_multiplicand <= '0;
      stage2_multiplier   <= '0;
      for (int unsigned bucket = 0; bucket < 2; bucket++) begin
        for (int unsigned path = 0; path < NumPaths; path++) last[bucket][path] <= '0;
      end
    end else begin
      stage2.valid <= select.valid;
      if (select.valid) begin
        stage2              <= select;
        stage2_multiplicand <= multiplicand;
        stage2_multiplier   <= multiplier;
        if (select.kind != OpConfig) last[select.retx][select.path] <= time_i.cycle;
      end
      if (select.kind == OpRefresh) begin
        refresh <= (refresh == RefreshW'(2 * NumPaths - 1)) ? '0 : refresh + 1'b1;
      end
    end
  end

  // ========================================================================
  // Stage 2: refill amount, ceiling and debit
  // ========================================================================

  assign product = ProductW'(stage2_multiplicand) * ProductW'(stage2_multiplier);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid   <= 1'b0;
      stage3_kind    <= OpRefresh;
      stage3_retx    <= 1'b0;
      stage3_held    <= 1'b0;
      stage3_port    <= '0;
      stage3_path    <= '0;
      stage3_bucket  <= '{default: '0};
      stage3_product <= '0;
      ceiling        <= '0;
      amount         <= '0;
      ceiling_less   <= '0;
    end else begin
      stage3_valid <= stage2.valid;
      if (stage2.valid) begin
        stage3_kind <= stage2.kind;
        stage3_retx <= stage2.retx;
        stage3_held <= stage2.held;
        stage3_port <= stage2.port;
        stage3_path <= stage2.path;
        stage3_bucket[0] <= stage2.retx ? '0 : NumPaths'(1) << stage2.path;
        stage3_bucket[1] <= stage2.retx ? NumPaths'(1) << stage2.path : '0;
        stage3_product <= product;
        ceiling <= LevelW'({depth[stage2.path], {FracW{1'b0}}});
        amount <= LevelW'({stage2.bytes, {FracW{1'b0}}});
        ceiling_less   <= LevelW'({depth[stage2.path], {FracW{1'b0}}})
                        - LevelW'({stage2.bytes, {FracW{1'b0}}});
      end
    end
  end

  // ========================================================================
  // Stage 3: level of the bucket
  // ========================================================================

  // The level is registered after its 64-way select, which takes the bucket
  // decoded into one flop per bucket, so no select line reaches every level.
  // An update of the same bucket in the last stage is forwarded instead.
  always_comb begin
    stage3_level = '0;
    for (int unsigned bucket = 0; bucket < 2; bucket++) begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        stage3_level |= stage3_bucket[bucket][path] ? level[bucket][path] : '0;
      end
    end
  end

  assign forward = stage4_valid && (stage4_kind != OpConfig) && (stage4_retx == stage3_retx)
                && (stage4_path == stage3_path);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage4_valid        <= 1'b0;
      stage4_kind         <= OpRefresh;
      stage4_retx         <= 1'b0;
      stage4_held         <= 1'b0;
      stage4_port         <= '0;
      stage4_path         <= '0;
      stage4_level        <= '0;
      stage4_product      <= '0;
      stage4_ceiling      <= '0;
      stage4_ceiling_less <= '0;
      stage4_amount       <= '0;
    end else begin
      stage4_valid <= stage3_valid;
      if (stage3_valid) begin
        stage4_kind         <= stage3_kind;
        stage4_retx         <= stage3_retx;
        stage4_held         <= stage3_held;
        stage4_port         <= stage3_port;
        stage4_path         <= stage3_path;
        stage4_level        <= forward ? next_level : stage3_level;
        stage4_product      <= stage3_product;
        stage4_ceiling      <= ceiling;
        stage4_ceiling_less <= ceiling_less;
        stage4_amount       <= amount;
      end
    end
  end

  // ========================================================================
  // Stage 4: refill, cap at the depth, then debit
  // ========================================================================

  // The sums with and without the debit are formed side by side, so the
  // cap and the debit need one adder delay.
  assign filled  = stage4_level + LevelW'(stage4_product);
  assign drained = stage4_level + LevelW'(stage4_product) - stage4_amount;

  always_comb begin
    unique case (stage4_kind)
      OpCharge: next_level = (filled > stage4_ceiling) ? stage4_ceiling_less : drained;
      default:  next_level = (filled > stage4_ceiling) ? stage4_ceiling : filled;
    endcase
  end

  // A bucket is full only against the depth now in force, so a DEPTH write
  // in flight never leaves a bucket marked full below its new depth.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        retx_rate[path] <= '0;
        level[0][path]  <= '0;
        level[1][path]  <= '0;
      end
      full[0] <= '0;
      full[1] <= '0;
    end else begin
      if (stage4_valid) begin
        if (stage4_kind == OpConfig) begin
          retx_rate[stage4_path] <= stage4_product[ProductW-1:FractionW];
        end else begin
          level[stage4_retx][stage4_path] <= next_level;
          full[stage4_retx][stage4_path]  <= (next_level == stage4_ceiling)
              && (stage4_ceiling == LevelW'({depth[stage4_path], {FracW{1'b0}}}));
        end
      end
      if (path_hit && cfg_offset == PathDepth) begin
        full[0][cfg_path] <= 1'b0;
        full[1][cfg_path] <= 1'b0;
      end
    end
  end

  // ========================================================================
  // Outputs
  // ========================================================================

  // Tokens are whole bytes, so the outputs work on the integer part of the
  // levels. The holds carry no fraction, which keeps the result exact.
  function automatic logic [LenW-1:0] whole_bytes(input logic signed [WholeW-1:0] value);
    if (value < 0) return '0;
    if (value > WholeW'({LenW{1'b1}})) return '1;
    return value[LenW-1:0];
  endfunction

  // A claim above the available bytes leaves nothing
  function automatic logic [TokenW-1:0] claimed_bytes(input logic [AvailW-1:0] bytes,
                                                      input logic [LenW-1:0] claim);
    logic signed [AvailW:0] value;
    value = $signed({1'b0, bytes}) - $signed({(AvailW - LenW + 1)'(0), claim});
    if (value < 0) return '0;
    if (value > (AvailW + 1)'({TokenW{1'b1}})) return '1;
    return value[TokenW-1:0];
  endfunction

  // Held bytes and debits not yet written leave the tokens of their path.
  // The bytes left are registered, so the tokens trail the level by one
  // cycle, which the reservations of the pacer cover. A claim leaves the
  // tokens in its own cycle, taken from the register output, and also
  // enters the register, because its hold is set only in the next cycle.
  // A value beyond AvailW bits saturates the tokens whatever the claim.
  always_comb begin
    logic        [ HeldW-1:0] held;
    logic signed [WholeW-1:0] left;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      held = '0;
      for (int unsigned port_index = 0; port_index < NumPorts; port_index++) begin
        if (hold_valid[port_index] && (hold_path[port_index] == PathIdxW'(path))) begin
          held = held + HeldW'(hold_bytes[port_index]);
        end
        if (debit_valid[port_index] && (debit_path[port_index] == PathIdxW'(path))) begin
          held = held + HeldW'(debit_bytes[port_index]);
        end
      end
      left = WholeW'(level[0][path] >>> FracW) - $signed(WholeW'(held));
      if (retx_claim_valid_i && claim_path == PathIdxW'(path)) begin
        left = left - $signed(WholeW'(retx_claim_i.bytes));
      end
      if (left < 0) available_next[path] = '0;
      else if (left > $signed(WholeW'(AvailMax))) available_next[path] = AvailMax;
      else available_next[path] = left[AvailW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_stale <= 1'b0;
      for (int unsigned path = 0; path < NumPaths; path++) available[path] <= '0;
    end else begin
      tokens_stale <= stage4_valid || retx_claim_valid_i || (retx_release_i != '0)
          || (retx_depart != '0);
      for (int unsigned path = 0; path < NumPaths; path++) available[path] <= available_next[path];
    end
  end

  always_comb begin
    logic signed [WholeW-1:0] retx_whole;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      if (retx_claim_valid_i && claim_path == PathIdxW'(path)) begin
        path_tokens_o[path] = claimed_bytes(available[path], retx_claim_i.bytes);
      end else begin
        path_tokens_o[path] = available[path][TokenW] ? '1 : available[path][TokenW-1:0];
      end

      retx_whole          = WholeW'(level[1][path] >>> FracW);
      path_port_o[path]   = port[path];
      retx_tokens_o[path] = whole_bytes(retx_whole);
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      path_rate_o[path] = rate_now[path];
      path_srtt_o[path] = srtt[path];
    end
  end

  always_comb begin
    count_o                  = '0;
    count_o[CntRateDecrease] = decrease;
  end

  assign stat_decrease_valid_o = decrease;
  assign stat_decrease_path_o  = decrease_path;

  // ========================================================================
  // Activity
  // ========================================================================

  // The refresh scan runs while a bucket below its depth can still gain
  // tokens. A bucket at a zero rate needs one refresh at that rate first,
  // so that its refill restarts from the time of the new rate.
  logic settled_q;
  logic refill_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_comb begin
    refill_pending = 1'b0;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      if (!full[0][path] && ((rate_now[path] != '0) || !idle_refill[0][path])) begin
        refill_pending = 1'b1;
      end
      if (!full[1][path] && ((retx_rate[path] != '0) || !idle_refill[1][path])) begin
        refill_pending = 1'b1;
      end
    end
  end

  // The gate is open in reset, because a reset held from power-up has no
  // falling edge and is then applied by the clock alone. The debit queues
  // raise in_ready on the first edge after reset, so the gate stays open
  // for that edge too.
  assign active_o = !rst_n || !settled_q || cfg_wr_valid_i || charge_valid_i
      || retx_charge_valid_i || rate_sample_valid_i || charge_out_valid
      || retx_out_valid || (dirty != '0) || stage2.valid || stage3_valid || stage4_valid
      || law_busy || refill_pending || retx_claim_valid_i || (retx_release_i != '0)
      || (retx_depart != '0) || (debit_due != '0) || tokens_stale;

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_charge_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid_i |-> charge_in_ready)
  else $error("jsn_pathrate: charge queue overflow");

  a_retx_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) retx_charge_valid_i |-> retx_in_ready)
  else $error("jsn_pathrate: retransmit charge queue overflow");

  // Activity, checked whenever the gate is open
  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_wr_valid_i || charge_valid_i || retx_charge_valid_i
                   || rate_sample_valid_i |-> active_o)
  else $error("jsn_pathrate: input valid while inactive");

  a_active_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   select.valid && (select.kind == OpRefresh) && (multiplicand != '0) |-> active_o)
  else $error("jsn_pathrate: bucket refill pending while inactive");

  for (genvar port_index = 0; port_index < NumPorts; port_index++) begin : g_hold_checks
    a_hold_single :
    assert property (@(posedge clk) disable iff (!rst_n)
                     retx_claim_valid_i && claim_port == PortW'(port_index)
                     |-> !hold_valid[port_index] || retx_release_i[port_index]
                         || retx_depart[port_index])
    else $error("jsn_pathrate: second retransmit claim on port %0d", port_index);

    a_hold_release :
    assert property (@(posedge clk) disable iff (!rst_n)
                     retx_release_i[port_index] |-> hold_valid[port_index])
    else $error("jsn_pathrate: release on port %0d without a claim", port_index);

    a_hold_departure :
    assert property (@(posedge clk) disable iff (!rst_n)
                     retx_depart[port_index] |-> hold_valid[port_index] && !debit_due[port_index]
                     && (!debit_valid[port_index] || (stage4_valid && stage4_held
                                                      && stage4_port == PortW'(port_index)))
                     && (PathIdxW'(depart_i[port_index].path) == hold_path[port_index]))
    else $error("jsn_pathrate: retransmit departure on port %0d without its claim", port_index);
  end

  a_level_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage4_valid && stage4_kind != OpConfig |-> next_level <= stage4_ceiling)
  else $error("jsn_pathrate: path %0d bucket above its depth", stage4_path);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
