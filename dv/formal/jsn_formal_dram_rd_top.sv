// ==========================================================================
// jsn_formal_dram_rd_top.sv : read engine proof environment
// ==========================================================================

module jsn_formal_dram_rd_top
  import jsn_pkg::*;
  import jsn_formal_pkg::*;
(
    input logic                clk,
    input logic                read_req_valid,
    input frame_req_t          read_req,
    input logic                ar_ready,
    input logic                r_valid,
    input axi_rdata_t          r_in,
    input logic [1:0]          data_fd_ready,
    input logic [1:0]          data_beat_ready,
    input logic [1:0]          retx_fd_ready,
    input logic [1:0]          retx_beat_ready,
    input logic [15:0]         free_seq,
    input logic [31:0]         free_const
);
  localparam jsn_cfg_t Cfg = JsnCfgFormalRead;
  localparam int unsigned Ids = Cfg.num_read_ids;

  logic                rst_n;
  logic                init;
  logic                ar_valid;
  axi_addr_t           ar;
  logic                r_ready;
  logic                read_done_valid;
  read_done_t          read_done;
  logic                desc_valid;
  desc_info_t          desc;
  logic [1:0]          data_fd_valid;
  frame_desc_t         data_fd [2];
  logic [1:0]          data_beat_valid;
  egress_beat_t        data_beat [2];
  logic [1:0]          retx_fd_valid;
  frame_desc_t         retx_fd [2];
  logic [1:0]          retx_beat_valid;
  egress_beat_t        retx_beat [2];
  count_pulse_t        count;
  logic                active;
  logic [Ids-1:0]      busy_q;
  logic [Ids-1:0]      issued_q;
  logic [AxiAddrW-1:0] addr_q [Ids];
  logic [AxiLenW-1:0]  len_q [Ids];
  logic [AxiLenW-1:0]  count_q [Ids];
  logic [1:0]          requests_q [4];
  logic [AxiAddrW-1:0] beat_addr;
  logic [1:0]          buffer;
  logic [AxiIdW-1:0]   r_id;

  jsn_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .init (init)
  );

  jsn_formal_free u_free (
      .clk      (clk),
      .init     (init),
      .seq_i    (free_seq),
      .const_i  (free_const),
      .any_seq  (),
      .any_const()
  );

  // ------------------------------------------------------------------------
  // Memory model
  // ------------------------------------------------------------------------

  // Each burst answers on its own ID with its beats in address order, IDs
  // interleave freely, and every beat carries its word address (bits 39:6)
  // in bits 33:0 of both halves. Every other bit, the descriptor's length
  // included, is free.
  assign r_id = r_in.id;
  assign beat_addr = addr_q[r_id[1:0]] + AxiAddrW'({count_q[r_id[1:0]], 6'b0});

  always_ff @(posedge clk) begin
    if (init) begin
      busy_q   <= '0;
      issued_q <= '0;
    end else begin
      issued_q <= busy_q;
      for (int id = 0; id < Ids; id++) begin
        if (r_valid && r_ready && (r_id == AxiIdW'(id))) begin
          count_q[id] <= count_q[id] + 1'b1;
          if (r_in.last) busy_q[id] <= 1'b0;
        end
        if (ar_valid && ar_ready && (ar.id == AxiIdW'(id))) begin
          busy_q[id]  <= 1'b1;
          addr_q[id]  <= ar.addr;
          len_q[id]   <= ar.len;
          count_q[id] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (init) begin
      assume (!r_valid && !read_req_valid);
    end else if (r_valid) begin
      assume (32'(r_id) < Ids && busy_q[r_id[1:0]] && issued_q[r_id[1:0]]);
      assume (r_in.last == (count_q[r_id[1:0]] == len_q[r_id[1:0]]));
      assume (r_in.resp == 2'b00);
      assume (r_in.data[33:0] == beat_addr[39:6]);
      assume (r_in.data[289:256] == beat_addr[39:6]);
    end
  end

  // ------------------------------------------------------------------------
  // Requests
  // ------------------------------------------------------------------------

  // At most three requests per buffer, fewer than its frame entries, so no
  // request finds its buffer full
  assign buffer = {read_req.port[0], (read_req.kind == KindRetx) || (read_req.kind == KindProbe)};

  always_ff @(posedge clk) begin
    if (init) begin
      requests_q <= '{default: '0};
    end else if (read_req_valid) begin
      requests_q[buffer] <= requests_q[buffer] + 1'b1;
    end
  end

  always_comb begin
    if (!init && read_req_valid) begin
      assume (requests_q[buffer] != 2'd3);
      assume (read_req.port[0] == read_req.port);
      assume (read_req.addr[5:0] == '0);
    end
  end

  // ------------------------------------------------------------------------
  // Unit
  // ------------------------------------------------------------------------

  // Every stream keeps the reset segment bound
  logic [SegUnitsW-1:0] seg_bound[Cfg.num_streams];

  always_comb begin
    for (int stream = 0; stream < Cfg.num_streams; stream++) seg_bound[stream] = SegUnitsW'(128);
  end

  jsn_dram_rd #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seg_bound_i      (seg_bound),
      .read_req_valid_i (read_req_valid),
      .read_req_i       (read_req),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r_in),
      .read_done_valid_o(read_done_valid),
      .read_done_o      (read_done),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .data_fd_valid_o  (data_fd_valid),
      .data_fd_ready_i  (data_fd_ready),
      .data_fd_o        (data_fd),
      .data_beat_valid_o(data_beat_valid),
      .data_beat_ready_i(data_beat_ready),
      .data_beat_o      (data_beat),
      .retx_fd_valid_o  (retx_fd_valid),
      .retx_fd_ready_i  (retx_fd_ready),
      .retx_fd_o        (retx_fd),
      .retx_beat_valid_o(retx_beat_valid),
      .retx_beat_ready_i(retx_beat_ready),
      .retx_beat_o      (retx_beat),
      .count_o          (count),
      .active_o         (active)
  );
endmodule
