// ==========================================================================
// sampling_common.svh : helpers of the sampling tests
// ==========================================================================

// Shared with forked threads, see tb_top
bit              sampling_source_done;
bit              sampling_error;
int unsigned     sampling_unused;
int              sampling_offset;
bit              sampling_held;
logic            sampling_ready_before [2];
logic            sampling_ready_after  [2];

// Returns once the ingest port has taken no beat for quiet cycles
task automatic sampling_wait_stall(input int quiet = 64, input int limit = 20_000);
  longint unsigned count;
  longint unsigned last;
  count = u_src.accepted_count;
  last  = cycle;
  for (int c = 0; c < limit; c++) begin
    @(posedge clk);
    #1;
    if (u_src.accepted_count != count) begin
      count = u_src.accepted_count;
      last  = cycle;
    end
    if (cycle - last >= 64'(quiet)) return;
  end
  tb_fail($sformatf("stimulus: ingest port still taking beats after %0d cycles", limit));
endtask

// Cycle in which pready completed the last APB access
longint unsigned sampling_pready_cycle;

initial begin
  forever begin
    @(posedge clk);
    if (psel && penable && pready) sampling_pready_cycle = cycle;
  end
end

// Every packet of the stream in the model, as payload lengths
function automatic string sampling_lengths(input int stream);
  string text;
  text = "";
  foreach (model.streams[stream].packets[i])
    text = {text, $sformatf(" %0d", model.streams[stream].packets[i].length())};
  return text;
endfunction

// Cycle of the last first beat of a transfer taken at the ingest port
longint unsigned sampling_first_beat_cycle;
bit              sampling_port_open;

initial begin
  sampling_port_open = 1'b0;
  forever begin
    @(posedge clk);
    if (!por_n) sampling_port_open = 1'b0;
    else if (s_ingest_tvalid && s_ingest_tready) begin
      if (!sampling_port_open) sampling_first_beat_cycle = cycle;
      sampling_port_open = !s_ingest_tlast;
    end
  end
end

// An access with its access phase in the engine reset must complete with
// pslverr and no wait state. The model is not told, because the access
// has no effect. Returns a description of what differed.
task automatic sampling_refused(input bit write, input int unsigned addr, input int unsigned data,
                                input string what, output string report);
  bit error;
  u_apb.access(write, addr, data, write ? 4'hF : 4'h0, sampling_unused, error);
  report = "";
  if (!error || u_apb.last_wait_cycles != 0)
    report = $sformatf(" %s in reset completed with pslverr %0b after %0d wait states;", what,
                       error, u_apb.last_wait_cycles);
endtask

// The full-size build runs each test under a name of its own
function automatic string sampling_name(input string base);
  return NumStreams > 8 ? {base, "_full"} : base;
endfunction
