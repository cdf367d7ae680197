// ==========================================================================
// jsn_tlm_rate_pkg.sv : path rate law reference model
// ==========================================================================

package jsn_tlm_rate_pkg;

  // ========================================================================
  // Path register offsets
  // ========================================================================

  localparam int unsigned RatePathRate     = 32'h04;
  localparam int unsigned RatePathFloor    = 32'h10;
  localparam int unsigned RatePathCeiling  = 32'h14;
  localparam int unsigned RatePathLoss     = 32'h18;
  localparam int unsigned RatePathRtt      = 32'h1C;
  localparam int unsigned RatePathStep     = 32'h20;
  localparam int unsigned RatePathShift    = 32'h24;
  // The full-size testbench leaves out the rate tests that use these
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RatePathRateNow  = 32'h28;
  localparam int unsigned RatePathSrtt     = 32'h2C;

  localparam int unsigned RateFractionMask = 32'h0000_FFFF;
  localparam int unsigned RateCountDecrease = 25;
  /* verilator lint_on UNUSEDPARAM */

  // Departure seen at an egress port
  typedef struct {
    longint unsigned cycle;
    int              port;
    int              path;
    int              stream;
    int unsigned     seq;
    int unsigned     flags;
    int unsigned     frame_type;
    int unsigned     length;
  } path_departure_t;

  typedef struct {
    int unsigned floor_rate, ceiling, loss_limit, rtt_limit, step, shift_n, gain_g;
    int unsigned rate_now, srtt, last_change;
    bit have_srtt, changed;
  } rate_path_t;

  // ========================================================================
  // Registers
  // ========================================================================

  function automatic void rate_reset(ref rate_path_t p);
    p.floor_rate  = 0;
    p.ceiling     = 0;
    p.loss_limit  = 0;
    p.rtt_limit   = 0;
    p.step        = 0;
    p.shift_n     = 0;
    p.gain_g      = 0;
    p.rate_now    = 0;
    p.srtt        = 0;
    p.last_change = 0;
    p.have_srtt   = 0;
    p.changed     = 0;
  endfunction

  // A RATE write leaves the hold-off state alone.
  function automatic void rate_write(ref rate_path_t p, input int unsigned offset,
                                     input int unsigned data);
    case (offset)
      RatePathRate:    p.rate_now   = data;
      RatePathFloor:   p.floor_rate = data;
      RatePathCeiling: p.ceiling    = data;
      RatePathLoss:    p.loss_limit = data & RateFractionMask;
      RatePathRtt:     p.rtt_limit  = data;
      RatePathStep:    p.step       = data;
      RatePathShift: begin
        p.shift_n = data & 32'hF;
        p.gain_g  = (data >> 8) & 32'hF;
      end
      default: ;
    endcase
  endfunction

  // ========================================================================
  // Rate law
  // ========================================================================

  function automatic int unsigned rate_clamp(int unsigned rate, int unsigned floor_rate,
                                             int unsigned ceiling);
    int unsigned result;
    result = rate;
    if (result < floor_rate) result = floor_rate;
    if (result > ceiling) result = ceiling;
    return result;
  endfunction

  function automatic int unsigned rate_srtt_next(int unsigned srtt, int unsigned sample,
                                                 int unsigned gain);
    longint difference;
    difference = longint'({1'b0, sample}) - longint'({1'b0, srtt});
    difference = difference >>> gain;
    return int'(longint'({1'b0, srtt}) + difference);
  endfunction

  // rtt is the sample of step 1 and take_time the low word of the time of
  // day when the report is taken. A path with n of 0 still smooths SRTT.
  function automatic void rate_sample(ref rate_path_t p, input int unsigned loss_fraction,
                                      input int unsigned rtt, input int unsigned take_time,
                                      output bit decreased);
    longint unsigned raised;
    int unsigned since;
    bit slow;

    decreased = 0;

    // smoothed RTT
    if (!p.have_srtt) p.srtt = rtt;
    else p.srtt = rate_srtt_next(p.srtt, rtt, p.gain_g);
    p.have_srtt = 1;

    if (p.shift_n == 0) return;

    // hold-off
    since = take_time - p.last_change;
    if (p.changed && since < p.srtt) return;

    // decrease or increase
    slow = (loss_fraction & RateFractionMask) > p.loss_limit
        || (p.rtt_limit != 0 && p.srtt > p.rtt_limit);
    if (slow) begin
      p.rate_now = p.rate_now - (p.rate_now >> p.shift_n);
      decreased  = 1;
    end else begin
      raised = longint'(p.rate_now) + longint'(p.step);
      if (raised > 64'hFFFF_FFFF) raised = 64'hFFFF_FFFF;
      p.rate_now = int'(raised);
    end

    // clamp and keep the change time
    p.rate_now    = rate_clamp(p.rate_now, p.floor_rate, p.ceiling);
    p.last_change = take_time;
    p.changed     = 1;
  endfunction

  // Report form: the echoed departure time instead of the sample. An echo
  // of zero leaves the path alone.
  function automatic bit rate_report(ref rate_path_t p, input int unsigned loss_fraction,
                                     input int unsigned echo, input int unsigned take_time,
                                     output bit decreased);
    decreased = 0;
    if (echo == 0) return 0;
    rate_sample(p, loss_fraction, take_time - echo, take_time, decreased);
    return 1;
  endfunction

endpackage
