// ==========================================================================
// jsn_template_ram.sv : header template store shared by the framers
// ==========================================================================

module jsn_template_ram
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg            = JsnCfgDefault,
    parameter type      cfg_write_t    = jsn_pkg::cfg_write_t,
    parameter type      template_req_t = jsn_pkg::template_req_t,
    parameter type      template_rsp_t = jsn_pkg::template_rsp_t,

    localparam int unsigned Readers = Cfg.num_ports
) (
    input logic clk,
    input logic rst_n,

    input logic       cfg_wr_valid_i,
    input cfg_write_t cfg_wr_i,

    input  logic          [Readers-1:0] rd_req_valid_i,
    output logic          [Readers-1:0] rd_req_ready_o,
    input  template_req_t               rd_req_i      [Readers],
    output logic          [Readers-1:0] rd_rsp_valid_o,
    output template_rsp_t               rd_rsp_o      [Readers],
    output logic                        active_o
);

  localparam int unsigned Entries = Cfg.num_templates;
  localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned ReaderW = (Readers > 1) ? $clog2(Readers) : 1;
  localparam int unsigned RamW = 8 * TemplateStoredBytes;
  localparam int unsigned EntryLsb = $clog2(TemplateBytes);
  localparam int unsigned WindowBytes = Entries * TemplateBytes;

  // ========================================================================
  // Configuration write decode
  // ========================================================================

  logic [ApbAddrW-1:0] window_offset;
  logic                window_hit;
  logic [  EntryW-1:0] write_entry;
  logic [         4:0] write_word;
  logic                write_stored;
  logic [    RamW-1:0] write_mask;
  logic [    RamW-1:0] write_data;

  assign window_offset = cfg_wr_i.addr - RegTemplateBase;
  assign window_hit = cfg_wr_valid_i && (cfg_wr_i.addr >= RegTemplateBase) &&
      (window_offset < ApbAddrW'(WindowBytes));
  assign write_entry = EntryW'(window_offset >> EntryLsb);
  assign write_word = window_offset[EntryLsb-1:2];

  // Words past the longest header are accepted and dropped
  assign write_stored = window_hit && (int'(write_word) < TemplateStoredWords);

  always_comb begin
    write_mask = '0;
    for (int word = 0; word < TemplateStoredWords; word++) begin
      if (int'(write_word) == word) write_mask[32*word+:32] = '1;
    end
  end

  assign write_data = {TemplateStoredWords{cfg_wr_i.data}};

  // ========================================================================
  // Read arbitration
  // ========================================================================

  // A write cannot wait, so it takes the RAM and the readers retry. APB
  // writes come at most every second cycle.
  logic [Readers-1:0] grant;
  logic [ReaderW-1:0] grant_index;
  logic               grant_any;
  logic [ReaderW-1:0] next_reader_q;

  logic [ReaderW-1:0] candidate;

  always_comb begin
    grant       = '0;
    grant_index = '0;
    grant_any   = 1'b0;
    candidate   = '0;
    if (!write_stored) begin
      for (int step = 0; step < Readers; step++) begin
        candidate = ReaderW'((int'(next_reader_q) + step) % Readers);
        if (!grant_any && rd_req_valid_i[candidate]) begin
          grant[candidate] = 1'b1;
          grant_index      = candidate;
          grant_any        = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_reader_q <= '0;
    end else if (grant_any) begin
      next_reader_q <= (int'(grant_index) == Readers - 1) ? '0 : grant_index + 1'b1;
    end
  end

  assign rd_req_ready_o = grant;

  // ========================================================================
  // Storage
  // ========================================================================

  logic              ram_enable;
  logic [EntryW-1:0] ram_addr;
  logic [  RamW-1:0] ram_rdata;

  assign ram_enable = write_stored || grant_any;
  assign ram_addr   = write_stored ? write_entry : EntryW'(rd_req_i[grant_index].index);

  jsn_ram_sp #(
      .WIDTH(RamW),
      .DEPTH(Entries)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (write_stored),
      .addr (ram_addr),
      .wmask(write_mask),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  // ========================================================================
  // Responses
  // ========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid_o <= '0;
    end else begin
      rd_rsp_valid_o <= grant;
    end
  end

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      rd_rsp_o[reader].bytes = ram_rdata;
    end
  end

  // ========================================================================
  // Activity
  // ========================================================================

  // The gate is open in reset, because a reset held from power-up has no
  // falling edge and is then applied by the clock alone. The RAM output
  // holds while the gate is closed, so a response stays readable.
  assign active_o = !rst_n || cfg_wr_valid_i || (rd_req_valid_i != '0) || (rd_rsp_valid_o != '0);

  // ========================================================================
  // Assertions
  // ========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff only samples rst_n
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("jsn_template_ram: more than one read granted");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~rd_req_valid_i) == '0)
  else $error("jsn_template_ram: read granted without a request");

  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) write_stored |-> grant == '0)
  else $error("jsn_template_ram: read granted in a write cycle");

  a_active_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid_i || (rd_req_valid_i != '0) |-> active_o)
  else $error("jsn_template_ram: input valid while inactive");

  a_ram_active :
  assert property (@(posedge clk) disable iff (!rst_n) ram_enable |-> active_o)
  else $error("jsn_template_ram: RAM enabled while inactive");

  logic [Readers-1:0][TemplateW-1:0] request_index;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) request_index[reader] = rd_req_i[reader].index;
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_reader_checks
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid_i[reader] && !rd_req_ready_o[reader] |=>
        rd_req_valid_i[reader] && $stable(
        request_index[reader]
    ))
    else $error("jsn_template_ram: reader %0d dropped or changed a waiting request", reader);

    a_index_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid_i[reader] |-> int'(request_index[reader]) < Entries)
    else
      $error(
          "jsn_template_ram: reader %0d asks for entry %0d of %0d",
          reader,
          request_index[reader],
          Entries
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
