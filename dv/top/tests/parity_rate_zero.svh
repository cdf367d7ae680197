// ==========================================================================
// parity_rate_zero.svh : parity frames owed by a stream at rate 0
// ==========================================================================

// Departures of a stream seen at the egress so far, data or parity
function automatic int zero_departures(input int stream, input bit parity);
  int count;
  count = 0;
  foreach (u_path_mon.departures[i]) begin
    jsn_tlm_rate_pkg::path_departure_t entry;
    entry = u_path_mon.departures[i];
    if (entry.stream != stream) continue;
    if (parity && entry.frame_type == 2) count++;
    if (!parity && entry.frame_type == TypeData && (entry.flags & (FlagRetx | FlagProbe)) == 0)
      count++;
  end
  return count;
endfunction

// Waits until the stream's parity departures reach count, and fails with
// what after limit cycles
task automatic zero_wait_parity(input int stream, input int count, input int limit,
                                input string what);
  for (int c = 0; c < limit; c++) begin
    if (zero_departures(stream, 1'b1) >= count) return;
    @(posedge clk);
  end
  tb_fail($sformatf("%s: %0d parity frames of %0d left within %0d cycles", what,
                    zero_departures(stream, 1'b1), count, limit));
endtask

// Sends packets at 1 byte per cycle and sets RATE to 0 as soon as the last
// of them has started
task automatic zero_burst(input int stream, input int packets, input string what);
  int data_before;
  int parity_before;
  data_before = zero_departures(stream, 1'b0);
  reg_write(stream_reg(stream, StreamRate), 32'h0100_0000);
  for (int i = 0; i < packets; i++) send(stream, 256);
  for (int c = 0; c < 20_000 && zero_departures(stream, 1'b0) < data_before + packets; c++)
    @(posedge clk);
  parity_before = zero_departures(stream, 1'b1);
  reg_write(stream_reg(stream, StreamRate), 0);
  if (zero_departures(stream, 1'b0) != data_before + packets)
    tb_fail($sformatf("%s: stimulus: %0d data frames before RATE 0, expected %0d", what,
                      zero_departures(stream, 1'b0) - data_before, packets));
  if (zero_departures(stream, 1'b1) != parity_before)
    tb_fail($sformatf("%s: stimulus: a parity frame left before RATE 0", what));
endtask

// k = 4 and r = 2 on path 1. A group closed at k just before RATE 0, a
// group closed by the timeout after RATE 0, and with the timeout off a
// group that stays open at rate 0 until a mode commit closes it. Each
// group's parity frames must leave at rate 0, and a non-zero rate then
// restarts the stream's data.
task automatic test_parity_rate_zero();
  int streams[$] = '{1};
  int parity;
  int data;

  start_test("parity_rate_zero");
  counters_checked   = NumCounters;
  u_mem.read_latency = 26;

  reg_write(RegGroupTimeout, 0);
  reg_write(stream_reg(1, StreamModeParity), make_parity(4, 2, 1));
  setup_departing_stream(1, 1, 0, 1'b0, 1'b0, 12, 64'h00_4200_0000, 4, 0);
  start_checker();

  // closed at k, then RATE 0
  zero_burst(1, 4, "group closed at k");
  zero_wait_parity(1, 2, 2000, "group closed at k before RATE 0");

  // open at RATE 0, closed by the timeout of 16 ticks
  reg_write(RegGroupTimeout, 16);
  zero_burst(1, 2, "group closed by the timeout");
  zero_wait_parity(1, 4, 4000, "group closed by the timeout at RATE 0");

  // open at RATE 0 with the timeout off, closed by a mode commit
  reg_write(RegGroupTimeout, 0);
  zero_burst(1, 2, "group closed by a commit");
  parity = zero_departures(1, 1'b1);
  repeat (5000) @(posedge clk);
  if (zero_departures(1, 1'b1) != parity)
    tb_fail("a group left parity frames at RATE 0 with the timeout off and no commit");
  reg_write(stream_reg(1, StreamCtrl), ('hA1 << 8) | CtrlEnable | CtrlCommit);
  zero_wait_parity(1, 6, 2000, "group closed by a commit at RATE 0");

  // no data frame at RATE 0, then a restart
  send(1, 256);
  wait_written();
  data = zero_departures(1, 1'b0);
  repeat (3000) @(posedge clk);
  if (zero_departures(1, 1'b0) != data) tb_fail("a data frame left at RATE 0");
  reg_write(stream_reg(1, StreamRate), 32'h0100_0000);
  for (int i = 0; i < 3; i++) send(1, 256);
  end_parity_test(streams);
  $display("NOTE %s: %0d data and %0d parity frames", current_test, zero_departures(1, 1'b0),
           zero_departures(1, 1'b1));
  if (zero_departures(1, 1'b1) != 8) tb_fail($sformatf("%0d parity frames, expected 8",
                                                       zero_departures(1, 1'b1)));
  pass_test();
endtask
