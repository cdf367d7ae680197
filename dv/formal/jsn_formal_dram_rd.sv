// ==========================================================================
// jsn_formal_dram_rd.sv : read data reaches its own frame in order
// ==========================================================================

module jsn_formal_dram_rd
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t    Cfg       = JsnCfgDefault,
    parameter int unsigned FrameBits = $bits(jsn_pkg::frame_req_t),
    parameter int unsigned BeatBits  = $bits(jsn_pkg::egress_beat_t)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    read_req_valid_i,
    input logic [FrameBits-1:0]                    read_req_i,
    input logic                                    ar_valid_o,
    input logic                                    ar_ready_i,
    input axi_addr_t                               ar_o,
    input logic                                    r_valid_i,
    input logic                                    r_ready_o,
    input axi_rdata_t                              r_i,
    input logic [Cfg.num_ports-1:0]                data_beat_valid_o,
    input logic [Cfg.num_ports-1:0]                data_beat_ready_i,
    input logic [BeatBits-1:0]                     data_beat_o [Cfg.num_ports],
    input logic [Cfg.num_ports-1:0]                retx_beat_valid_o,
    input logic [Cfg.num_ports-1:0]                retx_beat_ready_i,
    input logic [BeatBits-1:0]                     retx_beat_o [Cfg.num_ports]
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned Ids = 1 << AxiIdW;
  localparam int unsigned Buffers = 2 * NumPorts;
  localparam int unsigned CountW = 8;
  localparam int unsigned WordIndexW = 7;
  localparam int unsigned BeatIndexW = WordIndexW + 1;
  localparam int unsigned HalfW = AxiDataW / 2;

  // Bits compared: the whole word in simulation, the address tag that the
  // proof's memory model places in each half otherwise
`ifdef FORMAL
  localparam logic [HalfW-1:0] CompareMask = HalfW'(34'h3_ffff_ffff);
`else
  localparam logic [HalfW-1:0] CompareMask = '1;
`endif

  frame_req_t request;
  assign request = frame_req_t'(read_req_i);

  // ========================================================================
  // Address of every R beat
  // ========================================================================

  logic [AxiAddrW-1:0] id_addr_q  [Ids];
  logic [         4:0] id_count_q [Ids];
  logic [     Ids-1:0] id_busy_q;
  logic                r_take;
  logic [AxiAddrW-1:0] r_addr;

  // Beats of an ID without a burst are stray and carry no word
  assign r_take = r_valid_i && r_ready_o && id_busy_q[r_i.id];
  assign r_addr = id_addr_q[r_i.id] + AxiAddrW'({id_count_q[r_i.id], 6'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      for (int id = 0; id < Ids; id++) begin
        if (r_take && r_i.last && (r_i.id == AxiIdW'(id))) id_busy_q[id] <= 1'b0;
        if (ar_valid_o && ar_ready_i && (ar_o.id == AxiIdW'(id))) id_busy_q[id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < Ids; id++) begin
      if (r_take && (r_i.id == AxiIdW'(id))) id_count_q[id] <= id_count_q[id] + 1'b1;
      if (ar_valid_o && ar_ready_i && (ar_o.id == AxiIdW'(id))) begin
        id_addr_q[id]  <= ar_o.addr;
        id_count_q[id] <= '0;
      end
    end
  end

  // ========================================================================
  // Frames open in each buffer
  // ========================================================================

  // Buffer 2p holds the data frames of port p and 2p + 1 its
  // retransmissions. Every frame that reads from DRAM ends with one beat
  // with last set, aborted or not.
  logic [Buffers-1:0] beat_take;
  logic [Buffers-1:0] beat_last;
  egress_beat_t       beat        [Buffers];
  logic [ CountW-1:0] open_q      [Buffers];
  logic               request_reads;
  logic [        1:0] request_buffer;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      beat[2*port]          = egress_beat_t'(data_beat_o[port]);
      beat[2*port+1]        = egress_beat_t'(retx_beat_o[port]);
      beat_take[2*port]     = data_beat_valid_o[port] && data_beat_ready_i[port];
      beat_take[2*port+1]   = retx_beat_valid_o[port] && retx_beat_ready_i[port];
    end
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      beat_last[buffer] = beat_take[buffer] && beat[buffer].last;
    end
  end

  assign request_reads = read_req_valid_i &&
      ((request.kind == KindData) || (request.kind == KindRetx));
  assign request_buffer = {request.port[0], request.kind == KindRetx};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < Buffers; buffer++) open_q[buffer] <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        open_q[buffer] <= open_q[buffer] +
            CountW'(request_reads && (request_buffer == 2'(buffer))) -
            CountW'(beat_last[buffer]);
      end
    end
  end

  // ========================================================================
  // Tracked frame and word
  // ========================================================================

  // The proof follows one frame and one payload word of it, both picked by
  // the solver. In simulation they are picked at random whenever no frame
  // is tracked.
  logic                  choose;
  logic [WordIndexW-1:0] choose_word;

`ifdef FORMAL
  assign choose      = u_free.any_seq[4];
  assign choose_word = WordIndexW'(u_free.any_const[15:8]);
`else
  // A local LFSR makes the random picks, so the testbench's own random
  // sequence is not disturbed
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign choose      = lfsr_q[1:0] == 2'b00;
  assign choose_word = WordIndexW'(lfsr_q[7:4]);
`endif

  logic                  tracking_q;
  logic                  done_q;
  logic [           1:0] buffer_q;
  logic [    CountW-1:0] ahead_q;
  logic [WordIndexW-1:0] word_q;
  logic [  AxiAddrW-1:0] word_addr_q;
  logic                  captured_q;
  logic [  AxiDataW-1:0] captured_data_q;
  logic [BeatIndexW-1:0] beat_index_q;
  logic                  start;
  logic                  own_take;
  egress_beat_t          own_beat;
  logic                  word_beat;
  logic [     HalfW-1:0] expected_half;
  logic                  half_mismatch;
  logic                  not_landed;

  assign start = !tracking_q && !done_q && choose && request_reads;
  assign own_take = tracking_q && (ahead_q == '0) && beat_take[buffer_q];
  assign own_beat = beat[buffer_q];
  assign word_beat = own_take && !own_beat.aborted &&
      (beat_index_q[BeatIndexW-1:1] == word_q);
  assign expected_half = beat_index_q[0] ? captured_data_q[AxiDataW-1:HalfW] :
      captured_data_q[HalfW-1:0];
  assign half_mismatch = word_beat && captured_q &&
      (((own_beat.data ^ expected_half) & CompareMask) != '0);
  assign not_landed = word_beat && !captured_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q   <= 1'b0;
      done_q       <= 1'b0;
      captured_q   <= 1'b0;
      ahead_q      <= '0;
      beat_index_q <= '0;
    end else begin
      if (start) begin
        tracking_q   <= 1'b1;
        captured_q   <= 1'b0;
        beat_index_q <= '0;
        ahead_q      <= open_q[request_buffer] - CountW'(beat_last[request_buffer]);
      end
      if (tracking_q && (ahead_q != '0) && beat_last[buffer_q]) ahead_q <= ahead_q - 1'b1;
      if (tracking_q && r_take && (r_addr == word_addr_q) && (r_i.resp == 2'b00)) begin
        captured_q <= 1'b1;
      end
      if (own_take) beat_index_q <= beat_index_q + 1'b1;
      if (own_take && own_beat.last) begin
        tracking_q <= 1'b0;
`ifdef FORMAL
        done_q <= 1'b1;
`endif
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      buffer_q    <= request_buffer;
      word_q      <= choose_word;
      word_addr_q <= request.addr + AxiAddrW'({choose_word, 6'b0}) + AxiAddrW'(64);
    end
    if (tracking_q && !captured_q && r_take && (r_addr == word_addr_q)) captured_data_q <= r_i.data;
  end

  // ========================================================================
  // Properties
  // ========================================================================

  // Payload word i of a frame is presented as beats 2i and 2i + 1 of that
  // frame, after the word has returned from DRAM and with its data, so the
  // frames of a buffer keep their order and their own data whatever order
  // the bursts returned in.

`ifdef FORMAL
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (rst_n && !init) begin
      p_word_landed : assert (!not_landed);
      p_word_data : assert (!half_mismatch);
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      c_word_checked : cover (word_beat && captured_q);
      c_word_behind : cover (word_beat && captured_q && (word_q != '0));
      c_frame_behind : cover (own_take && own_beat.last && (beat_index_q != '0) && !own_beat.aborted &&
                              captured_q);
    end
  end
`else
  // A failure prints a FAIL line of its own test name and the run goes on,
  // so that the unit target can judge it by the known-failure list
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_formal_word_landed :
  assert property (@(posedge clk) disable iff (!rst_n) word_beat |-> captured_q)
  else $display("FAIL formal_dram_rd_order: word %0d presented before it returned (%0t)", word_q,
                $time);

  a_formal_word_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   word_beat && captured_q |->
                   ((own_beat.data ^ expected_half) & CompareMask) == '0)
  else $display("FAIL formal_dram_rd_order: word %0d of the frame at %h carries other data (%0t)",
                word_q, word_addr_q, $time);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind jsn_dram_rd jsn_formal_dram_rd #(
    .Cfg      (Cfg),
    .FrameBits($bits(frame_req_t)),
    .BeatBits ($bits(egress_beat_t))
) u_formal_dram_rd (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_req_valid_i (read_req_valid_i),
    .read_req_i       (read_req_i),
    .ar_valid_o       (ar_valid_o),
    .ar_ready_i       (ar_ready_i),
    .ar_o             (ar_o),
    .r_valid_i        (r_valid_i),
    .r_ready_o        (r_ready_o),
    .r_i              (r_i),
    .data_beat_valid_o(data_beat_valid_o),
    .data_beat_ready_i(data_beat_ready_i),
    .data_beat_o      (data_beat_o),
    .retx_beat_valid_o(retx_beat_valid_o),
    .retx_beat_ready_i(retx_beat_ready_i),
    .retx_beat_o      (retx_beat_o)
);
