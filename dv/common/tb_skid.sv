// ==========================================================================
// tb_skid.sv : skid buffer against a queue model
// ==========================================================================

module tb_skid #(
    parameter bit FallThrough = 1'b0,
    parameter bit LoadIdle    = 1'b0
);

  localparam int Seed = 5;
  localparam int Beats = 20000;
  localparam int Watchdog = 200000;

  typedef struct packed {
    logic [15:0] serial;
    logic [7:0]  salt;
  } item_t;

  logic  clk;
  logic  rst_n;
  logic  in_valid;
  logic  in_ready;
  item_t in_data;
  logic  out_valid;
  logic  out_ready;
  item_t out_data;

  bit    running;
  int    errors;
  item_t expected[$];
  int    sent;
  int    received;
  int    streak;
  int    longest_streak;
  int    spare_used;
  int    in_percent;
  int    out_percent;
  item_t held_data;
  bit    held;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  jsn_skid #(
      .T          (item_t),
      .FallThrough(FallThrough),
      .LoadIdle   (LoadIdle)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid_i(in_valid),
      .s_ready_o(in_ready),
      .s_data_i (in_data),
      .m_valid_o(out_valid),
      .m_ready_i(out_ready),
      .m_data_o (out_data)
  );

  function automatic item_t make_item(int serial);
    return '{serial: 16'(serial), salt: 8'(serial * 37 + 11)};
  endfunction

  // ========================================================================
  // Source, sink and checks
  // ========================================================================

  // The model keeps its records with blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!running) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      // Output beat held stable while it waits
      if (held && (!out_valid || out_data != held_data)) begin
        errors++;
        $display("ERROR output beat changed before ready");
      end
      held      = out_valid && !out_ready;
      held_data = out_data;

      // A beat taken now may leave in the same cycle when falling through
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        sent++;
      end

      // Output side: order and full throughput
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $display("ERROR beat %0d with nothing sent", out_data.serial);
        end else if (out_data != expected[0]) begin
          errors++;
          $display("ERROR beat %0d, expected %0d", out_data.serial, expected[0].serial);
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
        received++;
        streak++;
        if (streak > longest_streak) longest_streak = streak;
      end else begin
        streak = 0;
      end
      if (u_dut.full_q) spare_used++;

      // Input side: a beat stays until it is taken
      if (!(in_valid && !in_ready)) begin
        if (sent < Beats && ($urandom % 100) < in_percent) begin
          in_valid <= 1'b1;
          in_data  <= make_item(sent);
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready <= ($urandom % 100) < out_percent;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ========================================================================
  // Sequence
  // ========================================================================

  initial begin
    void'($urandom(Seed));
    running     = 1'b0;
    errors      = 0;
    rst_n       = 1'b0;
    in_percent  = 100;
    out_percent = 100;
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;

    // Phases of load: full rate, random, slow sink, slow source
    repeat (2000) @(posedge clk);
    in_percent  = 70;
    out_percent = 60;
    repeat (6000) @(posedge clk);
    in_percent  = 100;
    out_percent = 20;
    repeat (6000) @(posedge clk);
    in_percent  = 30;
    out_percent = 100;
    wait (sent == Beats);
    out_percent = 100;
    repeat (20) @(posedge clk);

    if (received != sent || expected.size() != 0) begin
      errors++;
      $display("ERROR %0d beats sent, %0d received", sent, received);
    end
    if (longest_streak < 1000) begin
      errors++;
      $display("ERROR longest back-to-back run %0d beats, full throughput not reached",
               longest_streak);
    end
    if (spare_used == 0) begin
      errors++;
      $display("ERROR buffer never full");
    end
    $display("tb_skid: fall-through %0d, load idle %0d, %0d beats, longest run %0d, full in %0d cycles",
             FallThrough, LoadIdle, received, longest_streak, spare_used);
    if (errors != 0) $fatal(1, "TEST FAILED tb_skid: %0d errors", errors);
    $display("TEST PASSED tb_skid");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_skid: watchdog after %0d cycles", Watchdog);
  end

endmodule
