// ==========================================================================
// jsn_pathrate_law.sv : per-path rate law and RATE_NOW
// ==========================================================================

module jsn_pathrate_law
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      rate_sample_t = jsn_pkg::rate_sample_t
) (
    input logic clk,
    input logic rst_n,

    // Path register writes, already decoded to a path in range
    input logic       write_valid_i,
    input cfg_write_t write_i,

    // Report samples
    input logic         rate_sample_valid_i,
    input rate_sample_t rate_sample_i,

    // Path state
    output logic [        RateW-1:0] rate_now_o     [Cfg.num_paths],
    output logic [             31:0] srtt_o         [Cfg.num_paths],
    output logic [Cfg.num_paths-1:0] rate_set_o,
    output logic                     decrease_o,
    output logic [        PathW-1:0] decrease_path_o,
    output logic                     busy_o
);

  localparam int unsigned NumPaths = Cfg.num_paths;
  localparam int unsigned PathIdxW = (NumPaths > 1) ? $clog2(NumPaths) : 1;
  localparam int unsigned TimeLowW = 32;
  localparam int unsigned LossW = 16;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned DiffW = TimeLowW + 1;

  // Copies of the sample's decoded path, one per group of fields
  localparam int unsigned CopyRate = 0;
  localparam int unsigned CopySrtt = 1;
  localparam int unsigned CopyChange = 2;
  localparam int unsigned CopyStep = 3;
  localparam int unsigned CopyFloor = 4;
  localparam int unsigned CopyCeiling = 5;
  localparam int unsigned CopyRttLimit = 6;
  localparam int unsigned CopyShort = 7;
  localparam int unsigned Copies = 8;

  typedef logic [RateW-1:0] rate_t;
  typedef logic [TimeLowW-1:0] time_low_t;

  // Path state picked for a sample in stage 2
  typedef struct packed {
    logic [ShiftW-1:0] gain;
    time_low_t         srtt_base;
    time_low_t         last_change;
    rate_t             rate;
    rate_t             step;
    logic [ShiftW-1:0] shift;
    logic [LossW-1:0]  loss_limit;
    time_low_t         rtt_limit;
    rate_t             floor_rate;
    rate_t             ceiling;
    logic              changed;
  } path_state_t;

  // New SRTT and both clamped rates, written back in the next cycle
  typedef struct packed {
    logic [PathIdxW-1:0] path;
    time_low_t           srtt;
    rate_t               rate;
    rate_t               rate_down;
    rate_t               rate_up;
    time_low_t           since;
    logic                loss_high;
    time_low_t           rtt_limit;
    logic                law_on;
    logic                changed;
    time_low_t           take_time;
    logic                rate_written;
  } result_t;

  // Registers
  rate_t                       floor_rate          [NumPaths];
  rate_t                       ceiling             [NumPaths];
  logic         [   LossW-1:0] loss_limit          [NumPaths];
  time_low_t                   rtt_limit           [NumPaths];
  rate_t                       step                [NumPaths];
  logic         [  ShiftW-1:0] shift_n             [NumPaths];
  logic         [  ShiftW-1:0] gain_g              [NumPaths];

  // Law state
  rate_t                       rate_now            [NumPaths];
  time_low_t                   srtt                [NumPaths];
  time_low_t                   last_change         [NumPaths];
  logic         [NumPaths-1:0] have_srtt;
  logic         [NumPaths-1:0] changed;

  // Pipeline
  logic                        sample_valid;
  rate_sample_t                sample;
  logic                        sample_rate_written;
  logic         [NumPaths-1:0] sample_select       [  Copies];
  path_state_t                 picked;
  logic                        result_valid;
  result_t                     result;
  result_t                     result_next;

  // Write-back
  logic                        held;
  logic                        slow;
  logic                        apply;
  rate_t                       law_rate;
  logic                        law_rate_load;

  // ========================================================================
  // Path registers
  // ========================================================================

  // RATE is written at once, because path_rate_o shows it. The other
  // registers are written one cycle late, so a sample, which reads them in
  // the cycle after its own, still sees only the writes before it.
  logic         [PathIdxW-1:0] write_path;
  logic         [         6:0] write_offset;
  logic                        rate_write;
  logic                        config_valid;
  logic         [PathIdxW-1:0] config_path;
  logic         [         6:0] config_offset;
  logic         [        31:0] config_data;

  assign write_path   = PathIdxW'(write_i.addr[11:7]);
  assign write_offset = write_i.addr[6:0];
  assign rate_write   = write_valid_i && (write_offset == PathRate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_valid <= 1'b0;
    end else begin
      config_valid <= write_valid_i && (write_offset != PathRate);
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_i) begin
      config_path   <= write_path;
      config_offset <= write_offset;
      config_data   <= write_i.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        floor_rate[path] <= '0;
        ceiling[path]    <= '0;
        loss_limit[path] <= '0;
        rtt_limit[path]  <= '0;
        step[path]       <= '0;
        shift_n[path]    <= '0;
        gain_g[path]     <= '0;
      end
    end else if (config_valid) begin
      unique case (config_offset)
        PathFloor:     floor_rate[config_path] <= config_data;
        PathCeiling:   ceiling[config_path] <= config_data;
        PathLossLimit: loss_limit[config_path] <= config_data[LossW-1:0];
        PathRttLimit:  rtt_limit[config_path] <= config_data;
        PathStep:      step[config_path] <= config_data;
        PathLawShift: begin
          shift_n[config_path] <= config_data[ShiftW-1:0];
          gain_g[config_path]  <= config_data[8+:ShiftW];
        end
        default:       ;
      endcase
    end
  end

  // ========================================================================
  // Stage 1: sample and its path
  // ========================================================================

  // The sample arrives late from the retransmit scheduler and its path
  // would select some 280 bits of every path, so it is only registered
  // here, with its path decoded once for each group of fields.
  logic                sample_take;
  logic [PathIdxW-1:0] sample_path;

  assign sample_take = rate_sample_valid_i && (int'(rate_sample_i.path) < int'(NumPaths));
  assign sample_path = PathIdxW'(rate_sample_i.path);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid        <= 1'b0;
      sample              <= '0;
      sample_rate_written <= 1'b0;
    end else begin
      sample_valid <= sample_take;
      if (sample_take) begin
        sample              <= rate_sample_i;
        sample_rate_written <= rate_write && (write_path == sample_path);
      end
    end
  end

  // Kept apart in synthesis, so that each copy drives one group of fields
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned copy = 0; copy < Copies; copy++) sample_select[copy] <= '0;
    end else if (sample_take) begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        sample_select[copy] <= NumPaths'(1) << sample_path;
      end
    end
  end

  // ========================================================================
  // Stage 2: path state, hold-off time, SRTT, both rates and clamp
  // ========================================================================

  // No write-back falls between the sample's cycle and this one, because
  // samples are 3 cycles apart, and a RATE write in that cycle is flagged,
  // so the state picked here is the state of the sample's cycle. A first
  // sample runs the average from zero with g of 0, which gives the sample
  // itself.
  always_comb begin
    picked = '0;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      picked.rate |= sample_select[CopyRate][path] ? rate_now[path] : '0;
      picked.srtt_base |= (sample_select[CopySrtt][path] && have_srtt[path]) ? srtt[path] : '0;
      picked.last_change |= sample_select[CopyChange][path] ? last_change[path] : '0;
      picked.changed |= sample_select[CopyChange][path] && changed[path];
      picked.step |= sample_select[CopyStep][path] ? step[path] : '0;
      picked.floor_rate |= sample_select[CopyFloor][path] ? floor_rate[path] : '0;
      picked.ceiling |= sample_select[CopyCeiling][path] ? ceiling[path] : '0;
      picked.rtt_limit |= sample_select[CopyRttLimit][path] ? rtt_limit[path] : '0;
      picked.loss_limit |= sample_select[CopyShort][path] ? loss_limit[path] : '0;
      picked.shift |= sample_select[CopyShort][path] ? shift_n[path] : '0;
      picked.gain |= (sample_select[CopyShort][path] && have_srtt[path]) ? gain_g[path] : '0;
    end
  end

  // The ceiling wins over a floor above it.
  function automatic rate_t clamp(input rate_t value, input rate_t low, input rate_t high);
    if (value > high || (value < low && low > high)) return high;
    if (value < low) return low;
    return value;
  endfunction

  logic signed [DiffW-1:0] difference;
  logic signed [DiffW-1:0] srtt_step;
  logic        [DiffW-1:0] srtt_sum;
  rate_t                   rate_down;
  logic        [  RateW:0] raised;
  rate_t                   rate_up;
  logic                    sample_rate_write;

  assign sample_rate_write = rate_write && (write_path == PathIdxW'(sample.path));
  assign difference        = $signed({1'b0, sample.rtt}) - $signed({1'b0, picked.srtt_base});
  assign srtt_step         = difference >>> picked.gain;
  assign srtt_sum          = {1'b0, picked.srtt_base} + srtt_step;
  assign rate_down         = picked.rate - (picked.rate >> picked.shift);
  assign raised            = {1'b0, picked.rate} + {1'b0, picked.step};
  assign rate_up           = raised[RateW] ? '1 : raised[RateW-1:0];

  always_comb begin
    result_next              = '0;
    result_next.path         = PathIdxW'(sample.path);
    result_next.srtt         = srtt_sum[TimeLowW-1:0];
    result_next.rate         = picked.rate;
    result_next.rate_down    = clamp(rate_down, picked.floor_rate, picked.ceiling);
    result_next.rate_up      = clamp(rate_up, picked.floor_rate, picked.ceiling);
    result_next.since        = sample.take_time - picked.last_change;
    result_next.loss_high    = sample.loss_fraction > picked.loss_limit;
    result_next.rtt_limit    = picked.rtt_limit;
    result_next.law_on       = (picked.shift != '0);
    result_next.changed      = picked.changed;
    result_next.take_time    = sample.take_time;
    result_next.rate_written = sample_rate_written || sample_rate_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result       <= '0;
    end else begin
      result_valid <= sample_valid;
      if (sample_valid) result <= result_next;
    end
  end

  // ========================================================================
  // Stage 3: hold-off, direction and write-back
  // ========================================================================

  // A RATE write to the path while its sample is in flight replaces the
  // law's rate, as if the write came after the sample. The rest of the
  // sample (SRTT, change time, count) still takes effect.
  assign held = result.changed && (result.since < result.srtt);
  assign slow = result.loss_high || ((result.rtt_limit != '0) && (result.srtt > result.rtt_limit));
  assign apply = result_valid && result.law_on && !held;
  assign law_rate = slow ? result.rate_down : result.rate_up;
  assign law_rate_load = apply && !result.rate_written && !(rate_write && (write_path == result.path))
                      && (law_rate != result.rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        rate_now[path]    <= '0;
        srtt[path]        <= '0;
        last_change[path] <= '0;
      end
      have_srtt  <= '0;
      changed    <= '0;
      rate_set_o <= '0;
      decrease_o <= 1'b0;
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        if (rate_write && (write_path == PathIdxW'(path))) begin
          rate_now[path] <= write_i.data;
        end else if (law_rate_load && (result.path == PathIdxW'(path))) begin
          rate_now[path] <= law_rate;
        end
      end
      if (result_valid) begin
        srtt[result.path]      <= result.srtt;
        have_srtt[result.path] <= 1'b1;
      end
      if (apply) begin
        last_change[result.path] <= result.take_time;
        changed[result.path]     <= 1'b1;
      end
      rate_set_o <= law_rate_load ? (NumPaths'(1) << result.path) : '0;
      decrease_o <= apply && slow;
    end
  end

  always_ff @(posedge clk) begin
    if (apply && slow) decrease_path_o <= PathW'(result.path);
  end

  // A sample in flight, a pulse that must fall or a register write to land
  assign busy_o = rate_sample_valid_i || sample_valid || result_valid || (rate_set_o != '0)
      || decrease_o || config_valid;

  // ========================================================================
  // Outputs
  // ========================================================================

  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      rate_now_o[path] = rate_now[path];
      srtt_o[path]     = srtt[path];
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rate_sample_valid_i |-> !sample_valid && !result_valid)
  else $error("jsn_pathrate_law: sample while another is in flight");

  a_rate_below_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_valid |-> result_next.rate_down <= picked.ceiling
                                    && result_next.rate_up <= picked.ceiling)
  else $error("jsn_pathrate_law: path %0d clamped rate above its ceiling", sample.path);

  a_rate_above_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_valid && picked.floor_rate <= picked.ceiling
                   |-> result_next.rate_down >= picked.floor_rate
                       && result_next.rate_up >= picked.floor_rate)
  else $error("jsn_pathrate_law: path %0d clamped rate below its floor", sample.path);

  a_srtt_between :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_valid |-> !difference[DiffW-1]
                                    ? (srtt_sum <= {1'b0, picked.srtt_base} + difference
                                       && srtt_sum >= {1'b0, picked.srtt_base})
                                    : (srtt_sum >= {1'b0, picked.srtt_base} + difference
                                       && srtt_sum <= {1'b0, picked.srtt_base}))
  else $error("jsn_pathrate_law: path %0d SRTT outside the sample and the old value", sample.path);

  a_load_only_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) law_rate_load |-> apply)
  else $error("jsn_pathrate_law: rate loaded without a change");

  a_rate_set_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rate_set_o))
  else $error("jsn_pathrate_law: more than one rate set at once");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
