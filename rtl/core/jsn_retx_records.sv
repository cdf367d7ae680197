// ==========================================================================
// jsn_retx_records.sv : departure record RAM, allocation and stamps
// ==========================================================================

module jsn_retx_records
  import jsn_pkg::*;
  import jsn_retx_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg          = JsnCfgDefault,
    localparam int unsigned Streams      = Cfg.num_streams,
    localparam int unsigned Ports        = Cfg.num_ports,
    localparam int unsigned Records      = Cfg.retx_slots,
    localparam int unsigned StreamIndexW = (Streams > 1) ? $clog2(Streams) : 1,
    localparam int unsigned RecordW      = (Records > 1) ? $clog2(Records) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Allocation by a selection
    input  logic                    alloc_valid_i,
    input  logic [StreamIndexW-1:0] alloc_stream_i,
    input  logic [     RecordW-1:0] alloc_record_i,
    input  logic [     WindowW-1:0] alloc_index_i,
    input  logic [       PathW-1:0] alloc_path_i,
    // Departures of retransmissions
    input  logic [       Ports-1:0] stamp_valid_i,
    input  logic [StreamIndexW-1:0] stamp_stream_i [  Ports],
    input  logic [     RecordW-1:0] stamp_record_i [  Ports],
    input  logic [ RecordTimeW-1:0] stamp_time_i   [  Ports],
    output logic                    stamp_waiting_o,
    // Read at the report handshake, fields valid in the next cycle
    input  logic                    read_valid_i,
    input  logic [StreamIndexW-1:0] read_stream_i,
    output logic [ RecordTimeW-1:0] record_time_o  [Records],
    output logic [     WindowW-1:0] record_index_o [Records],
    output logic [       PathW-1:0] record_path_o  [Records],
    output logic [     Records-1:0] record_departed_o,
    output logic                    ram_enable_o
);

  localparam int unsigned RecordRowW = Records * RecordBits;

  // Field positions inside a record
  localparam int unsigned TimeLsb = 0;
  localparam int unsigned IndexLsb = RecordTimeW;
  localparam int unsigned PathLsb = RecordTimeW + WindowW;
  localparam int unsigned DepartedLsb = RecordTimeW + WindowW + PathW;

  // ========================================================================
  // Declarations
  // ========================================================================

  logic [Ports-1:0] stamp_pend_q;
  logic [StreamIndexW-1:0] stamp_stream_q[Ports];
  logic [RecordW-1:0] stamp_record_q[Ports];
  logic [RecordTimeW-1:0] stamp_time_q[Ports];
  logic [Ports-1:0] stamp_write;
  logic [StreamIndexW-1:0] stamp_stream;
  logic [RecordW-1:0] stamp_record;
  logic [RecordTimeW-1:0] stamp_time;

  logic wr_en;
  logic [StreamIndexW-1:0] wr_addr;
  logic [RecordRowW-1:0] wr_mask;
  logic [RecordRowW-1:0] wr_data;
  logic [RecordRowW-1:0] rd_data;

  assign ram_enable_o = wr_en || read_valid_i;

  // ========================================================================
  // Write port
  // ========================================================================

  // Allocation writes go first. A stamp waits in its port register, which
  // is free again long before the next departure of that port.
  always_comb begin
    stamp_write = '0;
    if (!alloc_valid_i) begin
      for (int port = Ports - 1; port >= 0; port--) begin
        if (stamp_pend_q[port]) stamp_write = Ports'(1) << port;
      end
    end
  end

  always_comb begin
    stamp_stream = '0;
    stamp_record = '0;
    stamp_time   = '0;
    for (int port = 0; port < Ports; port++) begin
      if (stamp_write[port]) begin
        stamp_stream = stamp_stream_q[port];
        stamp_record = stamp_record_q[port];
        stamp_time   = stamp_time_q[port];
      end
    end
  end

  // Every record has the same data in every position, and the one-hot mask
  // picks the record. A shift by record * RecordBits would build a barrel
  // shifter as wide as the row for each field. The fields stay zero while
  // nothing is written, so the macro inputs do not toggle.
  always_comb begin
    wr_en   = alloc_valid_i || (stamp_write != '0);
    wr_addr = alloc_valid_i ? alloc_stream_i : stamp_stream;
    wr_mask = '0;
    wr_data = '0;
    for (int record = 0; record < Records; record++) begin
      wr_data[record*RecordBits+TimeLsb+:RecordTimeW] = stamp_time;
      wr_data[record*RecordBits+DepartedLsb] = !alloc_valid_i && (stamp_write != '0);
      if (alloc_valid_i) begin
        wr_data[record*RecordBits+IndexLsb+:WindowW] = alloc_index_i;
        wr_data[record*RecordBits+PathLsb+:PathW]    = alloc_path_i;
        if (alloc_record_i == RecordW'(record)) begin
          wr_mask[record*RecordBits+IndexLsb+:WindowW+PathW+1] = '1;
        end
      end else if ((stamp_write != '0) && (stamp_record == RecordW'(record))) begin
        wr_mask[record*RecordBits+TimeLsb+:RecordTimeW] = '1;
        wr_mask[record*RecordBits+DepartedLsb] = 1'b1;
      end
    end
  end

  jsn_ram_1r1w #(
      .WIDTH(RecordRowW),
      .DEPTH(Streams)
  ) u_records (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (read_valid_i),
      .rd_addr(read_stream_i),
      .rd_data(rd_data)
  );

  always_comb begin
    for (int record = 0; record < Records; record++) begin
      record_time_o[record]  = rd_data[record*RecordBits+TimeLsb+:RecordTimeW];
      record_index_o[record] = rd_data[record*RecordBits+IndexLsb+:WindowW];
      record_path_o[record]  = rd_data[record*RecordBits+PathLsb+:PathW];
      record_departed_o[record] = rd_data[record*RecordBits+DepartedLsb];
    end
  end

  // ========================================================================
  // Stamps
  // ========================================================================

  assign stamp_waiting_o = (stamp_pend_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_pend_q <= '0;
    end else begin
      stamp_pend_q <= (stamp_pend_q & ~stamp_write) | stamp_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (stamp_valid_i[port]) begin
        stamp_stream_q[port] <= stamp_stream_i[port];
        stamp_record_q[port] <= stamp_record_i[port];
        stamp_time_q[port]   <= stamp_time_i[port];
      end
    end
  end

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_stamp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (stamp_valid_i & stamp_pend_q & ~stamp_write) == '0)
  else $error("jsn_retx_records: departure stamp overwritten before it was written");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
