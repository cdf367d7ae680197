// ==========================================================================
// parity_r4_8k_adjacent.svh : r = 4 over 8 KB payloads, adjacent contexts
// ==========================================================================

task automatic test_parity_r4_8k_adjacent();
  int          streams[$] = '{1, 2, 3};
  int unsigned bases  [3] = '{0, 1000, 2000};

  start_test("parity_r4_8k_adjacent");
  counters_checked = NumCounters;
  u_mem.read_latency    = 26;
  u_mem.reorder         = 1'b1;
  u_mem.r_valid_percent = 90;

  // Streams 1 and 2 use the adjacent contexts 1 and 2 of port 0, and
  // stream 3 context 1 of port 1. k = 5, r = 4, 8 KB segments at 10 bytes
  // per cycle, and sequence numbers 1,000 apart so the drop lists name
  // one stream each.
  foreach (streams[i]) begin
    reg_write(stream_reg(streams[i], StreamModeParity), make_parity(5, 4, i == 1 ? 2 : 1));
    setup_retx_stream(streams[i], i, i / 2, i == 2, 1'b0, 40 + i,
                      64'h00_4800_0000 + 64'h0100_0000 * streams[i], 128, 32'h0A00_0000, 5,
                      1'b1, bases[i], 1'b1);
  end

  // Stream 1 loses members 0 to 3 of group 2, which all four parity frames
  // rebuild. Stream 2 loses members 0 and 3 and parity frames 5 and 7 of
  // group 3. Stream 3 loses member 0 and every parity frame of group 1, so
  // that member is resent.
  g_sink[0].u_sink.drop_data_seqs = '{5, 6, 7, 8, 1010, 1013};
  g_sink[0].u_sink.drop_parity    = '{parity_drop_key(2, 3, 5), parity_drop_key(2, 3, 7)};
  g_sink[1].u_sink.drop_data_seqs = '{2000};
  g_sink[1].u_sink.drop_parity    = '{
      parity_drop_key(3, 1, 5), parity_drop_key(3, 1, 6), parity_drop_key(3, 1, 7),
      parity_drop_key(3, 1, 8)
  };
  start_retx();
  receiver.parity_hold  = 40_000;
  receiver.report_timer = 4000;

  // Mostly full segments, with an odd length, a short one and one byte
  for (int t = 0; t < 20; t++) begin
    foreach (streams[i]) begin
      while (int'(model.allocated_packets(streams[i])) - stream_frames[streams[i]] >= 12)
        @(posedge clk);
      case (t % 7)
        2:       send(streams[i], 8191);
        4:       send(streams[i], 3000 + int'($urandom % 2000));
        6:       send(streams[i], t == 6 ? 1 : 8192);
        default: send(streams[i], 8192);
      endcase
    end
  end
  end_parity_retx(streams, 400_000);

  if (recovered_packets[1] != 4 || recovered_packets[2] != 2 || recovered_packets[3] != 0)
    tb_fail($sformatf("members rebuilt %0d, %0d and %0d, expected 4, 2 and 0",
                      recovered_packets[1], recovered_packets[2], recovered_packets[3]));
  if (!was_resent(3, 2000)) tb_fail("stream 3 seq 2000 was not resent");
  pass_test();
endtask
