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

  typedef logic [RateW-1:0] rate_t;
  typedef logic [TimeLowW-1:0] time_low_t;

  // Sample with the path state it read, one cycle after the report
  typedef struct packed {
    logic [PathIdxW-1:0] path;
    time_low_t           rtt;
    logic [ShiftW-1:0]   gain;
    time_low_t           srtt_base;
    time_low_t           last_change;
    rate_t               rate;
    rate_t               step;
    logic [ShiftW-1:0]   shift;
    logic                loss_high;
    time_low_t           rtt_limit;
    rate_t               floor_rate;
    rate_t               ceiling;
    logic                law_on;
    logic                changed;
    time_low_t           take_time;
    logic                rate_written;
  } entry_t;

  // New SRTT and both clamped rates, written back in the next cycle
  typedef struct packed {
    logic [PathIdxW-1:0] path;
    time_low_t           srtt;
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
  rate_t                    floor_rate    [NumPaths];
  rate_t                    ceiling       [NumPaths];
  logic      [   LossW-1:0] loss_limit    [NumPaths];
  time_low_t                rtt_limit     [NumPaths];
  rate_t                    step          [NumPaths];
  logic      [  ShiftW-1:0] shift_n       [NumPaths];
  logic      [  ShiftW-1:0] gain_g        [NumPaths];

  // Law state
  rate_t                    rate_now      [NumPaths];
  time_low_t                srtt          [NumPaths];
  time_low_t                last_change   [NumPaths];
  logic      [NumPaths-1:0] have_srtt;
  logic      [NumPaths-1:0] changed;

  // Pipeline
  logic                     entry_valid;
  entry_t                   entry;
  entry_t                   entry_next;
  logic                     result_valid;
  result_t                  result;
  result_t                  result_next;

  // Write-back
  logic                     held;
  logic                     slow;
  logic                     apply;
  rate_t                    law_rate;
  logic                     law_rate_load;

  // ========================================================================
  // Path registers
  // ========================================================================

  logic      [PathIdxW-1:0] write_path;
  logic      [         6:0] write_offset;
  logic                     rate_write;

  assign write_path   = PathIdxW'(write_i.addr[11:7]);
  assign write_offset = write_i.addr[6:0];
  assign rate_write   = write_valid_i && (write_offset == PathRate);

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
    end else if (write_valid_i) begin
      unique case (write_offset)
        PathFloor:     floor_rate[write_path] <= write_i.data;
        PathCeiling:   ceiling[write_path] <= write_i.data;
        PathLossLimit: loss_limit[write_path] <= write_i.data[LossW-1:0];
        PathRttLimit:  rtt_limit[write_path] <= write_i.data;
        PathStep:      step[write_path] <= write_i.data;
        PathLawShift: begin
          shift_n[write_path] <= write_i.data[ShiftW-1:0];
          gain_g[write_path]  <= write_i.data[8+:ShiftW];
        end
        default:       ;
      endcase
    end
  end

  // ========================================================================
  // Stage 1: read the path, loss compare
  // ========================================================================

  // Every register of the path is read in the cycle the sample arrives, so a
  // write in that cycle or later is ordered after the sample. A first sample
  // runs the average from zero with g of 0, which gives the sample itself.
  logic                sample_take;
  logic [PathIdxW-1:0] sample_path;

  assign sample_take = rate_sample_valid_i && (int'(rate_sample_i.path) < int'(NumPaths));
  assign sample_path = PathIdxW'(rate_sample_i.path);

  // Only the path selects and the loss compare are done here. The sample
  // arrives late in the cycle from the retransmit scheduler, so the hold-off
  // time and the rate and SRTT arithmetic wait for stage 2.
  always_comb begin
    entry_next              = '0;
    entry_next.path         = sample_path;
    entry_next.rtt          = rate_sample_i.rtt;
    entry_next.gain         = have_srtt[sample_path] ? gain_g[sample_path] : '0;
    entry_next.srtt_base    = have_srtt[sample_path] ? srtt[sample_path] : '0;
    entry_next.last_change  = last_change[sample_path];
    entry_next.rate         = rate_now[sample_path];
    entry_next.step         = step[sample_path];
    entry_next.shift        = shift_n[sample_path];
    entry_next.loss_high    = rate_sample_i.loss_fraction > loss_limit[sample_path];
    entry_next.rtt_limit    = rtt_limit[sample_path];
    entry_next.floor_rate   = floor_rate[sample_path];
    entry_next.ceiling      = ceiling[sample_path];
    entry_next.law_on       = (shift_n[sample_path] != '0);
    entry_next.changed      = changed[sample_path];
    entry_next.take_time    = rate_sample_i.take_time;
    entry_next.rate_written = rate_write && (write_path == sample_path);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      entry       <= '0;
    end else begin
      entry_valid <= sample_take;
      if (sample_take) entry <= entry_next;
    end
  end

  // ========================================================================
  // Stage 2: hold-off time, SRTT, both rates and clamp
  // ========================================================================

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

  assign difference = $signed({1'b0, entry.rtt}) - $signed({1'b0, entry.srtt_base});
  assign srtt_step  = difference >>> entry.gain;
  assign srtt_sum   = {1'b0, entry.srtt_base} + srtt_step;
  assign rate_down  = entry.rate - (entry.rate >> entry.shift);
  assign raised     = {1'b0, entry.rate} + {1'b0, entry.step};
  assign rate_up    = raised[RateW] ? '1 : raised[RateW-1:0];

  always_comb begin
    result_next              = '0;
    result_next.path         = entry.path;
    result_next.srtt         = srtt_sum[TimeLowW-1:0];
    result_next.rate_down    = clamp(rate_down, entry.floor_rate, entry.ceiling);
    result_next.rate_up      = clamp(rate_up, entry.floor_rate, entry.ceiling);
    result_next.since        = entry.take_time - entry.last_change;
    result_next.loss_high    = entry.loss_high;
    result_next.rtt_limit    = entry.rtt_limit;
    result_next.law_on       = entry.law_on;
    result_next.changed      = entry.changed;
    result_next.take_time    = entry.take_time;
    result_next.rate_written = entry.rate_written || (rate_write && (write_path == entry.path));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result       <= '0;
    end else begin
      result_valid <= entry_valid;
      if (entry_valid) result <= result_next;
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
                      && (law_rate != rate_now[result.path]);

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

  // A sample in flight, or a pulse that must fall
  assign busy_o = rate_sample_valid_i || entry_valid || result_valid || (rate_set_o != '0)
      || decrease_o;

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
                   rate_sample_valid_i |-> !entry_valid && !result_valid)
  else $error("jsn_pathrate_law: sample while another is in flight");

  a_rate_below_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> result_next.rate_down <= entry.ceiling
                                   && result_next.rate_up <= entry.ceiling)
  else $error("jsn_pathrate_law: path %0d clamped rate above its ceiling", entry.path);

  a_rate_above_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid && entry.floor_rate <= entry.ceiling
                   |-> result_next.rate_down >= entry.floor_rate
                       && result_next.rate_up >= entry.floor_rate)
  else $error("jsn_pathrate_law: path %0d clamped rate below its floor", entry.path);

  a_srtt_between :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> !difference[DiffW-1]
                                   ? (srtt_sum <= {1'b0, entry.srtt_base} + difference
                                      && srtt_sum >= {1'b0, entry.srtt_base})
                                   : (srtt_sum >= {1'b0, entry.srtt_base} + difference
                                      && srtt_sum <= {1'b0, entry.srtt_base}))
  else $error("jsn_pathrate_law: path %0d SRTT outside the sample and the old value", entry.path);

  a_load_only_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) law_rate_load |-> apply)
  else $error("jsn_pathrate_law: rate loaded without a change");

  a_rate_set_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rate_set_o))
  else $error("jsn_pathrate_law: more than one rate set at once");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
