// ==========================================================================
// tb_regs.sv : register unit testbench
// ==========================================================================

`timescale 1ns / 1ps

module tb_regs;

  import jsn_pkg::*;

`ifdef TB_CFG_FULL
  localparam jsn_cfg_t Cfg = JsnCfgFull;
  localparam string Prefix = "regs_full_";
`else
  localparam jsn_cfg_t Cfg = JsnCfgSmall;
  localparam string Prefix = "regs_small_";
`endif

  localparam int NumStreams = Cfg.num_streams;
  localparam int NumPaths = Cfg.num_paths;
  localparam int NumContexts = Cfg.num_parity_ctx;
  localparam int NumTemplates = Cfg.num_templates;
  localparam int EventDepth = Cfg.event_depth;
  localparam int NumPorts = Cfg.num_ports;
  localparam int SwqDelay = 2;
  localparam int StatDelay = 3;
  // The APB input register adds one wait state to every access
  localparam int InputWait = 1;
  localparam int PreadyLowMax = 52 + InputWait;
  localparam int StoredWords = 12;
  localparam int PathWords = 10;
  localparam int GlobalCounts = 28;
  localparam int IntCauses = 9;
  localparam logic [8:0] StickyCauses = 9'b1_1110_0110;
  localparam int ClockGates = 13;
  localparam int AccessLimit = 2000;
  localparam longint CycleLimit = 2_000_000;

  // ========================================================================
  // Clock, reset and DUT
  // ========================================================================

  logic                               clk;
  logic                               por_n;
  logic                               rst_n;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic          [ApbAddrW-1:0]       paddr;
  logic          [ApbDataW-1:0]       pwdata;
  logic          [         3:0]       pstrb;
  logic          [         2:0]       pprot;
  logic                               pready;
  logic          [ApbDataW-1:0]       prdata;
  logic                               pslverr;
  logic                               irq;
  time_t                              time_now;
  logic                               cfg_wr_valid;
  cfg_write_t                         cfg_wr;
  logic                               mode_commit_valid;
  logic                               mode_commit_ready;
  logic                               mode_commit_refused;
  mode_commit_t                       mode_commit;
  logic                               status_req_valid;
  logic                               status_req_ready;
  logic          [ StreamW-1:0]       status_req_stream;
  logic                               status_rsp_valid;
  stream_state_t                      status_rsp;
  logic                               event_valid;
  event_t                             event_data;
  // Streams stopped by a repeated write error, as the ingest reports them
  logic [NumStreams-1:0]              stream_stopped;
  logic                               unrec_valid;
  logic                               unrec_ready;
  event_t                             unrec_data;
  swq_status_t                        swq_status          [NumPorts];
  logic          [NumPorts-1:0]       swq_read;
  logic          [         9:0]       swq_word            [NumPorts];
  logic          [NumPorts-1:0]       swq_data_valid;
  logic          [        31:0]       swq_data            [NumPorts];
  logic          [NumPorts-1:0]       swq_pop;
  count_pulse_t                       count_pulse;
  logic [NumGuardCounts-1:0][31:0]    guard_count;
  logic          [NumPaths-1:0][31:0] path_rate;
  logic          [NumPaths-1:0][31:0] path_srtt;
  logic          [        12:0]       clock_enable;
  logic                               stat_read_valid;
  stat_read_t                         stat_read;
  logic                               stat_rsp_valid;
  logic          [        63:0]       stat_rsp_data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  jsn_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (clk),
      .por_n                (por_n),
      .rst_n                (rst_n),
      .engine_run_i         (rst_n),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .pready_o             (pready),
      .prdata_o             (prdata),
      .pslverr_o            (pslverr),
      .irq_o                (irq),
      .time_i               (time_now),
      .cfg_wr_valid_o       (cfg_wr_valid),
      .cfg_wr_o             (cfg_wr),
      .mode_commit_valid_o  (mode_commit_valid),
      .mode_commit_ready_i  (mode_commit_ready),
      .mode_commit_refused_i(mode_commit_refused),
      .mode_commit_o        (mode_commit),
      .status_req_valid_o   (status_req_valid),
      .status_req_ready_i   (status_req_ready),
      .status_req_stream_o  (status_req_stream),
      .status_rsp_valid_i   (status_rsp_valid),
      .status_rsp_i         (status_rsp),
      .event_valid_i        (event_valid),
      .event_i              (event_data),
      .stream_stopped_i     (stream_stopped),
      .unrec_valid_i        (unrec_valid),
      .unrec_ready_o        (unrec_ready),
      .unrec_i              (unrec_data),
      .swq_status_i         (swq_status),
      .swq_read_o           (swq_read),
      .swq_word_o           (swq_word),
      .swq_data_valid_i     (swq_data_valid),
      .swq_data_i           (swq_data),
      .swq_pop_o            (swq_pop),
      .count_i              (count_pulse),
      .path_rate_i          (path_rate),
      .path_srtt_i          (path_srtt),
      .clock_enable_o       (clock_enable),
      .stat_read_valid_o    (stat_read_valid),
      .stat_read_o          (stat_read),
      .stat_read_rsp_valid_i(stat_rsp_valid),
      .stat_read_data_i     (stat_rsp_data),
      .guard_count_i        (guard_count)
  );

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL %swatchdog: %0d cycles", Prefix, cycle);
      $fatal(1);
    end
  end

  // ========================================================================
  // Error bookkeeping
  // ========================================================================

  int    errors;
  int    checks;
  string first_error;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      if (errors == 0) first_error = message;
      errors++;
      $display("  error at cycle %0d: %s", cycle, message);
    end
  endfunction

  int tests_failed;

  task automatic finish_test(input string name);
    if (checks == 0) check(1'b0, "no checks ran");
    if (errors == 0) begin
      $display("PASS %s%s (%0d checks)", Prefix, name, checks);
    end else begin
      $display("FAIL %s%s: %0d errors, first: %s", Prefix, name, errors, first_error);
      tests_failed++;
    end
    errors      = 0;
    checks      = 0;
    first_error = "";
  endtask

  // ========================================================================
  // Specification tables
  // ========================================================================

  function automatic logic [31:0] spec_stream_mask(input int word);
    case (word)
      0:       return 32'h0000_FF01;
      1:       return 32'h0000_00FF;
      2:       return 32'hFFFF_FFC0;
      3:       return 32'h0000_00FF;
      4:       return 32'h0000_001F;
      5:       return 32'h0000_0FFF;
      6:       return 32'hFFFF_FFFF;
      7:       return 32'h00FF_FFFF;
      8, 10:   return 32'h1F1F_FF0F;
      9, 11:   return 32'h1F1F_073F;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] spec_stream_reset(input int word);
    case (word)
      1:       return 32'd128;
      5:       return 32'd129;
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] spec_path_mask(input int offset);
    case (offset)
      'h00:    return 32'h0000_0001;
      'h0C:    return 32'h0000_FFFF;
      'h18:    return 32'h0000_FFFF;
      'h24:    return 32'h0000_0F0F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  typedef enum {
    AccUnmapped,
    AccRw,
    AccRo,
    AccW1c,
    AccWo,
    AccSwq,
    AccCount,
    AccPath,
    AccPathRo,
    AccStream,
    AccTemplate,
    AccStatLow,
    AccStatHigh,
    AccGuard
  } access_e;

  // Independent decode of the address map
  // Statistics counter of an address, from the tables of the specification
  function automatic bit spec_stat(input logic [19:0] addr, output int region, output int index,
                                   output int counter);
    int value;
    value = int'(addr);
    if (value >= 'h20000 && value < 'h20000 + 'h80 * NumStreams) begin
      region  = int'(StatRegionStream);
      index   = (value - 'h20000) / 'h80;
      counter = ((value - 'h20000) % 'h80) / 8;
      return counter < 10;
    end
    if (value >= 'h24000 && value < 'h24000 + 'h20 * NumPaths) begin
      region  = int'(StatRegionPath);
      index   = (value - 'h24000) / 'h20;
      counter = ((value - 'h24000) % 'h20) / 8;
      return counter < 3;
    end
    if (value >= 'h24400 && value < 'h24400 + 'h20 * 2) begin
      region  = int'(StatRegionPort);
      index   = (value - 'h24400) / 'h20;
      counter = ((value - 'h24400) % 'h20) / 8;
      return counter < 3;
    end
    region  = 0;
    index   = 0;
    counter = 0;
    return 0;
  endfunction

  function automatic access_e spec_access(input logic [19:0] byte_addr);
    logic [19:0] addr;
    int          value;
    int          region;
    int          index;
    int          counter;
    addr = {byte_addr[19:2], 2'b00};
    case (addr)
      20'h00000, 20'h00004, 20'h00020, 20'h00024, 20'h00030, 20'h00034: return AccRo;
      20'h00050, 20'h00058:                                             return AccRo;
      20'h0000C, 20'h00014, 20'h00018, 20'h0001C, 20'h00040, 20'h00044: return AccRw;
      20'h00048, 20'h0003C:                                             return AccRw;
      20'h00010, 20'h00038:                                             return AccW1c;
      20'h00054, 20'h0005C:                                             return AccWo;
      default:                                                          ;
    endcase
    value = int'(addr);
    if (value >= 'h00100 && value < 'h00100 + 4 * GlobalCounts) return AccCount;
    if (value >= 'h00200 && value < 'h00200 + 4 * 14) return AccGuard;
    if (value >= 'h10000 && value < 'h10000 + 'h1000 * NumPorts) return AccSwq;
    if (value >= 'h01000 && value < 'h01000 + 'h80 * NumPaths && addr[6:0] <= 7'h24) return AccPath;
    if (value >= 'h01000 && value < 'h01000 + 'h80 * NumPaths && addr[6:0] <= 7'h2C)
      return AccPathRo;
    if (value >= 'h04000 && value < 'h04000 + 'h40 * NumStreams) return AccStream;
    if (value >= 'h08000 && value < 'h08000 + 128 * NumTemplates) return AccTemplate;
    if (spec_stat(addr, region, index, counter)) return addr[2] ? AccStatHigh : AccStatLow;
    return AccUnmapped;
  endfunction

  function automatic logic [31:0] spec_global_mask(input logic [19:0] addr);
    case (addr)
      20'h0000C: return 32'h0000_1FFF;
      20'h00014: return 32'h0000_01FF;
      20'h0003C: return 32'h0000_007F;
      20'h00018: return 32'h0000_FFFF;
      20'h0001C: return 32'h0000_FFFF;
      20'h00040: return 32'h0000_FFFF;
      default:   return 32'h00FF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] spec_global_reset(input logic [19:0] addr);
    case (addr)
      20'h00018: return 32'd64;
      20'h0001C: return 32'd240;
      20'h00040: return 32'h4A53;
      20'h00048: return 32'd1024;
      20'h0003C: return 32'd1;
      default:   return 32'd0;
    endcase
  endfunction

  // ========================================================================
  // Address and value lists
  // ========================================================================

  logic [19:0] rw_addrs[8] = '{
      20'h0000C,
      20'h0003C,
      20'h00014,
      20'h00018,
      20'h0001C,
      20'h00040,
      20'h00044,
      20'h00048
  };
  logic [19:0] ro_addrs[8] = '{
      20'h00000,
      20'h00004,
      20'h00020,
      20'h00024,
      20'h00030,
      20'h00034,
      20'h00050,
      20'h00058
  };
  logic [19:0] unmapped_addrs[20] = '{
      20'h00008,
      20'h0002C,
      20'h00028,
      20'h1FFFC,
      20'h20050,
      20'h20078,
      20'h24018,
      20'h24458,
      20'h24800,
      20'h2FFFC,
      20'h0004C,
      20'h00060,
      20'h000FC,
      20'h00800,
      20'h02000,
      20'h03FFC,
      20'h12000,
      20'h1FFFC,
      20'h80000,
      20'hFFFFC
  };
  logic [3:0] partial_strobes[5] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE};
  int status_delays[3] = '{0, 3, 25};

  // ========================================================================
  // Reference model state
  // ========================================================================

  logic [31:0] m_global[logic [19:0]];
  logic [31:0] m_path[NumPaths][PathWords];
  // The buffer manager stand-in refuses the next commits while this is set
  bit commit_refuse;
  logic [31:0] m_stream[NumStreams][StoredWords];
  bit m_enabled[NumStreams];
  bit m_written[NumStreams];
  event_t m_events[$];
  logic [31:0] m_count[NumGlobalCounts];
  bit m_overflow;
  logic [IntCauses-1:0] m_int_sticky;
  logic [63:0] m_stat_salt;
  logic [31:0] m_stat_high;
  logic [31:0] m_tod_high;
  bit m_irq;
  stream_state_t m_status_table[NumStreams];
  cfg_write_t m_cfg_expected[$];
  logic [31:0] m_swq_salt[NumPorts];
  int m_swq_pops_expected[NumPorts];
  bit m_unrec_taken;

  bit m_prev_setup;
  bit m_prev_first;
  bit m_exec_error;
  logic [31:0] m_exec_rdata;
  longint m_exec_cycle;

  function automatic void model_reset();
    m_global.delete();
    foreach (rw_addrs[i]) m_global[rw_addrs[i]] = spec_global_reset(rw_addrs[i]);
    for (int path = 0; path < NumPaths; path++) begin
      for (int word = 0; word < PathWords; word++) m_path[path][word] = '0;
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int word = 0; word < StoredWords; word++)
      m_stream[stream][word] = spec_stream_reset(word);
      m_enabled[stream] = 1'b0;
      m_written[stream] = 1'b0;
    end
    m_events.delete();
    for (int index = 0; index < NumGlobalCounts; index++) m_count[index] = '0;
    m_overflow     = 1'b0;
    m_int_sticky   = '0;
    m_stat_high    = '0;
    m_tod_high     = '0;
    m_irq          = 1'b0;
    m_cfg_expected.delete();
    for (int port = 0; port < NumPorts; port++) m_swq_pops_expected[port] = 0;
    m_unrec_taken = 1'b0;
  endfunction

  function automatic bit spec_error(input bit write, input logic [19:0] byte_addr,
                                    input logic [31:0] data, input logic [3:0] strb);
    access_e        access;
    logic    [19:0] addr;
    int             stream;
    int             word;
    addr   = {byte_addr[19:2], 2'b00};
    access = spec_access(byte_addr);
    if (access == AccUnmapped) return 1'b1;
    if (!write) return access == AccTemplate;
    if (strb != 4'hF) return 1'b1;
    if (access == AccRo || access == AccCount || access == AccSwq || access == AccPathRo ||
        access == AccStatLow || access == AccStatHigh || access == AccGuard)
      return 1'b1;
    if (addr == 20'h00018) return (data == 0) || (data > 65535);
    if (addr == 20'h0003C) return (data == 0) || (data > 64);
    if (access == AccPath && addr[6:0] == 7'h24) return data[11:8] > 8;
    if (access != AccStream) return 1'b0;
    stream = (int'(addr) - 'h04000) >> 6;
    word   = int'(addr[5:2]);
    if (word == 13)
      return m_enabled[stream] || (m_status_table[stream].head != m_status_table[stream].tail);
    if (word >= 10) return 1'b1;
    if (word >= 1 && word <= 5 && m_enabled[stream]) return 1'b1;
    if (word == 0 && data[1] && commit_refuse) return 1'b1;
    case (word)
      1: return (data == 0) || (data > 128);
      4: return data > 16;
      5: return (data == 0) || (data > 4095);
      8:
      return (int'(data[20:16]) >= NumPaths) || (int'(data[28:24]) >= NumPaths) ||
                (int'(data[15:8]) >= NumTemplates);
      9:
      return (data[5:0] > 32) || (data[10:8] > 4) || (int'(data[20:16]) >= NumContexts) ||
                (int'(data[28:24]) >= NumContexts);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [IntCauses-1:0] model_int_status();
    logic [IntCauses-1:0] status;
    status    = m_int_sticky & StickyCauses;
    status[0] = m_events.size() >= int'(m_global[20'h0003C]);
    status[3] = swq_status[0].frames != 0;
    status[4] = swq_status[1].frames != 0;
    return status;
  endfunction

  // Statistics unit stand-in values, 64 bits per counter
  function automatic logic [63:0] stat_value(input int region, input int index, input int counter);
    logic [63:0] value;
    value = m_stat_salt ^ (64'(region) << 60) ^ (64'(index) * 64'h9E37_79B9_7F4A_7C15) ^
        (64'(counter) * 64'h0123_4567_89AB_CDEF);
    return value;
  endfunction

  function automatic logic [31:0] swq_value(input int port, input int word);
    return m_swq_salt[port] ^ (32'(word) * 32'h9E37_79B9) ^ (32'(port) << 30);
  endfunction

  function automatic logic [31:0] swq_status_word(input int port);
    return {
      8'd0, swq_status[port].frames, swq_status[port].head_error, 1'b0, swq_status[port].head_length
    };
  endfunction

  // Value a read returns, from the state before the access cycle
  function automatic logic [31:0] model_read(input logic [19:0] byte_addr);
    logic [19:0] addr;
    int          stream;
    int          word;
    int          path;
    addr = {byte_addr[19:2], 2'b00};
    case (spec_access(
        byte_addr
    ))
      AccRw:    return m_global[addr];
      AccCount: return m_count[(int'(addr)-'h00100)>>2];
      AccGuard: return guard_count[(int'(addr)-'h00200)>>2];
      AccWo:    return 32'd0;
      AccSwq:   return swq_value((int'(addr) - 'h10000) >> 12, int'(addr[11:2]));
      AccStatHigh: return m_stat_high;
      AccStatLow: begin
        int region;
        int index;
        int counter;
        void'(spec_stat(addr, region, index, counter));
        return stat_value(region, index, counter)[31:0];
      end
      AccPath: begin
        path = (int'(addr) - 'h01000) >> 7;
        return m_path[path][int'(addr[6:2])];
      end
      AccPathRo: begin
        path = (int'(addr) - 'h01000) >> 7;
        return (addr[6:0] == 7'h28) ? path_rate[path] : path_srtt[path];
      end
      AccStream: begin
        stream = (int'(addr) - 'h04000) >> 6;
        word   = int'(addr[5:2]);
        case (word)
          12:      return {30'd0, stream_stopped[stream], m_enabled[stream]};
          13:      return m_status_table[stream].next_seq;
          14:      return m_status_table[stream].send;
          15:      return m_status_table[stream].tail;
          default: return m_stream[stream][word];
        endcase
      end
      default:  ;
    endcase
    case (addr)
      20'h00000: return 32'h4A53_0100;
      20'h00004: return {8'd0, 8'(NumContexts), 8'(NumPaths), 8'(NumStreams)};
      20'h00010: return 32'(model_int_status());
      20'h00050: return swq_status_word(0);
      20'h00058: return swq_status_word(1);
      20'h00020: return time_now.tod[31:0];
      20'h00024: return m_tod_high;
      20'h00030: return (m_events.size() != 0) ? m_events[0].number : 32'd0;
      20'h00034: begin
        if (m_events.size() == 0) return 32'd0;
        return {1'b1, m_events[0].count, 3'(m_events[0].kind), 9'd0, m_events[0].stream};
      end
      20'h00038: return {m_overflow, 15'd0, 16'(m_events.size())};
      default:   return 32'd0;
    endcase
  endfunction

  function automatic void model_write(input logic [19:0] byte_addr, input logic [31:0] data);
    logic       [19:0] addr;
    int                stream;
    int                word;
    int                path;
    cfg_write_t        expected;
    addr          = {byte_addr[19:2], 2'b00};
    expected.addr = addr;
    expected.data = data;
    m_cfg_expected.push_back(expected);
    case (spec_access(
        byte_addr
    ))
      AccRw:   m_global[addr] = data & spec_global_mask(addr);
      AccWo:   if (data[0]) m_swq_pops_expected[(addr==20'h0005C)?1 : 0]++;
      AccPath: begin
        path                    = (int'(addr) - 'h01000) >> 7;
        m_path[path][int'(addr[6:2])] = data & spec_path_mask(int'(addr[6:0]));
      end
      AccStream: begin
        stream = (int'(addr) - 'h04000) >> 6;
        word   = int'(addr[5:2]);
        // The buffer manager stand-in takes the new sequence number
        if (word == 13) begin
          m_status_table[stream].next_seq = data;
          return;
        end
        m_stream[stream][word] = data & spec_stream_mask(word);
        m_written[stream]      = 1'b1;
        if (word == 0) begin
          m_enabled[stream] = data[0];
          if (data[1]) begin
            m_stream[stream][10] = m_stream[stream][8];
            m_stream[stream][11] = m_stream[stream][9];
          end
        end
      end
      default: ;
    endcase
  endfunction

  // ========================================================================
  // Reference model, updated at every clock edge
  // ========================================================================

  bit     force_event;
  event_t force_event_data;
  bit     force_count;
  int     force_count_index;

  initial
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        m_prev_setup = por_n && psel && !penable;
        m_prev_first = 1'b0;
        model_reset();
      end else begin
        bit          exec;
        bit          pop;
        bit          lost;
        logic [19:0] addr;
        logic [IntCauses-1:0] status_before;
        int          free;

        // The unit sees the bus through a register and executes at the end
        // of the second access cycle
        exec          = psel && penable && m_prev_first;
        addr          = {paddr[19:2], 2'b00};
        status_before = model_int_status();
        pop           = 1'b0;

        // Irq is a register of the status and mask before this edge
        m_irq         = |(status_before & m_global[20'h00014][IntCauses-1:0]);

        if (exec) begin
          m_exec_cycle = cycle;
          m_exec_error = spec_error(pwrite, paddr, pwdata, pstrb);
          m_exec_rdata = model_read(paddr);
          if (!m_exec_error && !pwrite) begin
            if (addr == 20'h00020) m_tod_high = time_now.tod[63:32];
            if (spec_access(addr) == AccStatLow) begin
              int region;
              int index;
              int counter;
              void'(spec_stat(addr, region, index, counter));
              m_stat_high = stat_value(region, index, counter)[63:32];
            end
            pop = (addr == 20'h00034) && (m_events.size() != 0);
          end
        end

        // Event queue, the unrecoverable event first
        lost = 1'b0;
        if (pop) void'(m_events.pop_front());
        free = EventDepth - m_events.size();
        check(unrec_ready == (free > 0), $sformatf(
              "unrec_ready %0b with %0d entries free", unrec_ready, free));
        m_unrec_taken = unrec_valid && (free > 0);
        if (m_unrec_taken) begin
          m_events.push_back(unrec_data);
          free--;
        end
        if (event_valid) begin
          if (free > 0) begin
            m_events.push_back(event_data);
          end else begin
            lost = 1'b1;
          end
        end

        // Counters
        for (int index = 0; index < NumGlobalCounts; index++) begin
          if (count_pulse[index] || (index == int'(CntEventsLost) && lost)) m_count[index]++;
        end

        // Sticky causes, a new cause wins over its clear
        if (exec && !m_exec_error && pwrite && addr == 20'h00010) begin
          m_int_sticky = m_int_sticky & ~pwdata[IntCauses-1:0];
        end
        if (exec && !m_exec_error && pwrite && addr == 20'h00038 && pwdata[31]) m_overflow = 1'b0;
        if (lost) begin
          m_overflow      = 1'b1;
          m_int_sticky[1] = 1'b1;
        end
        if (count_pulse[CntWriteError] || count_pulse[CntReadError]) m_int_sticky[2] = 1'b1;
        if (count_pulse[CntCommitRefused]) m_int_sticky[5] = 1'b1;
        if (count_pulse[CntIngestProtocol]) m_int_sticky[6] = 1'b1;
        if (count_pulse[CntStrayWriteResp] || count_pulse[CntStrayReadResp]) m_int_sticky[7] = 1'b1;
        if ((event_valid && event_data.kind inside {EvDropOldest, EvDropWrite}) || m_unrec_taken)
          m_int_sticky[8] = 1'b1;

        if (exec && !m_exec_error && pwrite) model_write(paddr, pwdata);

        m_prev_first = psel && penable && m_prev_setup;
        m_prev_setup = psel && !penable;
      end
    end

  // ========================================================================
  // Output monitors
  // ========================================================================

  bit     monitor_enable;
  longint cfg_cycle_log  [$];

  initial
    forever begin
      @(negedge clk);
      if (rst_n && monitor_enable) begin
        check(irq == m_irq, $sformatf("irq %0b, expected %0b", irq, m_irq));
        check(clock_enable == m_global[20'h0000C][ClockGates-1:0], $sformatf(
              "clock_enable_o %04h, expected %04h", clock_enable, m_global[20'h0000C]));
        if (cfg_wr_valid) begin
          cfg_cycle_log.push_back(cycle);
          if (m_cfg_expected.size() == 0) begin
            check(1'b0, $sformatf(
                  "unexpected configuration write %05h %08h", cfg_wr.addr, cfg_wr.data));
          end else begin
            cfg_write_t expected;
            expected = m_cfg_expected.pop_front();
            check(cfg_wr == expected, $sformatf(
                  "configuration write %05h %08h, expected %05h %08h",
                  cfg_wr.addr,
                  cfg_wr.data,
                  expected.addr,
                  expected.data
                  ));
          end
        end
      end
    end

  // ========================================================================
  // Time of day
  // ========================================================================

  always @(negedge clk) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now.tod   <= time_now.tod + 64'($urandom_range(40, 1)) * 64'h0100_0001;
      time_now.cycle <= time_now.cycle + 1;
    end
  end

  // ========================================================================
  // Path rate unit stand-in
  // ========================================================================

  // RATE_NOW and SRTT of one random path change now and then
  int path_input_rate;

  initial begin
    for (int path = 0; path < NumPaths; path++) begin
      path_rate[path] = $urandom;
      path_srtt[path] = $urandom;
    end
    forever begin
      @(negedge clk);
      if (int'($urandom_range(99)) < path_input_rate) begin
        int path;
        path            = $urandom_range(NumPaths - 1);
        path_rate[path] = $urandom;
        path_srtt[path] = $urandom;
      end
    end
  end

  // ========================================================================
  // Buffer manager stand-ins
  // ========================================================================

  int           commit_delay_max;
  bit           delay_fixed;
  bit           commit_pending;
  int           commit_wait;
  mode_commit_t commit_first;
  mode_commit_t commit_log       [$];
  longint       commit_cycle_log [$];
  int           commit_delay_log [$];

  initial
    forever begin
      @(negedge clk);
      mode_commit_refused = 1'($urandom_range(1));
      if (!rst_n) begin
        mode_commit_ready = 1'b0;
        commit_pending    = 1'b0;
      end else begin
        if (mode_commit_valid && !commit_pending) begin
          commit_pending = 1'b1;
          commit_wait    = delay_fixed ? commit_delay_max : $urandom_range(commit_delay_max);
          commit_first   = mode_commit;
          commit_delay_log.push_back(commit_wait);
        end
        if (commit_pending) begin
          check(mode_commit_valid && mode_commit == commit_first, "mode commit dropped or changed");
          if (commit_wait == 0) begin
            mode_commit_ready   = 1'b1;
            mode_commit_refused = commit_refuse;
            commit_pending      = 1'b0;
            commit_log.push_back(mode_commit);
            commit_cycle_log.push_back(cycle);
          end else begin
            mode_commit_ready = 1'b0;
            commit_wait--;
          end
        end else begin
          // Ready may also rest high while no commit waits
          mode_commit_ready = 1'($urandom_range(1));
        end
      end
    end

  int status_delay_max;
  int status_rsp_delay_max;
  bit status_pending;
  bit status_taken;
  int status_wait;
  int status_stream;
  int status_log           [$];

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        status_req_ready = 1'b0;
        status_rsp_valid = 1'b0;
        status_pending   = 1'b0;
        status_taken     = 1'b0;
      end else begin
        status_req_ready = 1'b0;
        status_rsp_valid = 1'b0;
        if (status_req_valid && !status_pending && !status_taken) begin
          status_pending = 1'b1;
          status_wait    = delay_fixed ? status_delay_max : $urandom_range(status_delay_max);
          status_stream  = int'(status_req_stream);
        end
        if (status_pending) begin
          check(status_req_valid && int'(status_req_stream) == status_stream,
                "status request dropped or changed");
          if (status_wait == 0) begin
            status_req_ready = 1'b1;
            status_pending = 1'b0;
            status_taken = 1'b1;
            status_wait = delay_fixed ? status_rsp_delay_max : $urandom_range(status_rsp_delay_max);
            status_log.push_back(status_stream);
          end else begin
            status_wait--;
          end
        end
        // A response may come in the cycle of the request handshake
        if (status_taken) begin
          if (status_wait == 0) begin
            status_rsp_valid = 1'b1;
            status_rsp       = m_status_table[status_stream];
            status_taken     = 1'b0;
          end else begin
            status_wait--;
          end
        end
      end
    end

  // ========================================================================
  // Software receive queue stand-ins
  // ========================================================================

  // Data answers come exactly SwqDelay cycles after the read
  int swq_read_log[$];
  int swq_pop_count[NumPorts];
  logic [9:0] swq_pipe_word[NumPorts][SwqDelay];
  bit swq_pipe_valid[NumPorts][SwqDelay];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int stage = 0; stage < SwqDelay; stage++) swq_pipe_valid[port][stage] <= 1'b0;
        swq_data_valid[port] <= 1'b0;
        swq_data[port]       <= '0;
        swq_pop_count[port]  <= 0;
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        swq_pipe_valid[port][0] <= swq_read[port];
        swq_pipe_word[port][0]  <= swq_word[port];
        for (int stage = 1; stage < SwqDelay; stage++) begin
          swq_pipe_valid[port][stage] <= swq_pipe_valid[port][stage-1];
          swq_pipe_word[port][stage]  <= swq_pipe_word[port][stage-1];
        end
        swq_data_valid[port] <= swq_pipe_valid[port][SwqDelay-2];
        swq_data[port] <= swq_pipe_valid[port][SwqDelay-2] ? swq_value(
            port, int'(swq_pipe_word[port][SwqDelay-2])
        ) : $urandom;
        if (swq_read[port]) swq_read_log.push_back(port * 1024 + int'(swq_word[port]));
        if (swq_pop[port]) swq_pop_count[port] <= swq_pop_count[port] + 1;
      end
    end
  end

  // ========================================================================
  // Statistics unit stand-in
  // ========================================================================

  // Answers exactly StatDelay cycles after the request with its own values
  stat_read_t stat_pipe      [StatDelay-1];
  bit         stat_pipe_valid[StatDelay-1];
  stat_read_t stat_read_log  [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < StatDelay - 1; stage++) stat_pipe_valid[stage] <= 1'b0;
      stat_rsp_valid <= 1'b0;
      stat_rsp_data  <= '0;
    end else begin
      stat_pipe_valid[0] <= stat_read_valid;
      stat_pipe[0]       <= stat_read;
      for (int stage = 1; stage < StatDelay - 1; stage++) begin
        stat_pipe_valid[stage] <= stat_pipe_valid[stage-1];
        stat_pipe[stage]       <= stat_pipe[stage-1];
      end
      stat_rsp_valid <= stat_pipe_valid[StatDelay-2];
      stat_rsp_data <= stat_pipe_valid[StatDelay-2] ? stat_value(
          int'(stat_pipe[StatDelay-2].region),
          int'(stat_pipe[StatDelay-2].index),
          int'(stat_pipe[StatDelay-2].counter)
      ) : {$urandom, $urandom};
      if (stat_read_valid) stat_read_log.push_back(stat_read);
    end
  end

  task automatic set_swq_status(input int port, input int frames);
    @(negedge clk);
    swq_status[port].frames      = 8'(frames);
    swq_status[port].head_error  = 1'($urandom);
    swq_status[port].head_length = 14'($urandom);
  endtask

  // ========================================================================
  // Event and counter pulse generator
  // ========================================================================

  int event_rate;
  int count_rate;

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        event_valid = 1'b0;
        event_data  = '0;
        count_pulse = '0;
      end else begin
        event_valid = force_event || (int'($urandom_range(99)) < event_rate);
        if (force_event) begin
          event_data = force_event_data;
        end else begin
          event_data.kind   = event_kind_e'($urandom_range(2, 1));
          event_data.stream = StreamW'($urandom_range(NumStreams - 1));
          event_data.number = $urandom;
          event_data.count  = (event_data.kind == EvDropWrite) ? EventCountW'($urandom_range(4095, 1)) :
                                                                  EventCountW'(1);
        end
        for (int index = 0; index < NumGlobalCounts; index++) begin
          count_pulse[index] = (int'($urandom_range(99)) < count_rate) ||
              (force_count && index == force_count_index);
        end
        // The register unit owns EVENTS_LOST, so no other unit pulses it
        count_pulse[CntEventsLost] = 1'b0;
      end
    end

  // Unrecoverable events are held until taken
  int     unrec_rate;
  int     unrec_serial;
  event_t unrec_sent   [$];

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        unrec_valid = 1'b0;
        unrec_data  = '0;
      end else begin
        if (unrec_valid && m_unrec_taken) begin
          unrec_sent.push_back(unrec_data);
          unrec_valid = 1'b0;
        end
        if (!unrec_valid && int'($urandom_range(99)) < unrec_rate) begin
          unrec_valid       = 1'b1;
          unrec_data.kind   = EvUnrecoverable;
          unrec_data.stream = StreamW'($urandom_range(NumStreams - 1));
          unrec_data.number = 32'(unrec_serial);
          unrec_data.count  = EventCountW'(1);
          unrec_serial++;
        end
      end
    end

  // Pulses for the executing cycle of a transfer started at this negedge,
  // the second cycle of its access phase
  task automatic inject_event_in_access(input event_t data);
    repeat (2) @(posedge clk);
    force_event      = 1'b1;
    force_event_data = data;
    @(posedge clk);
    force_event = 1'b0;
  endtask

  task automatic inject_count_in_access(input int index);
    repeat (2) @(posedge clk);
    force_count       = 1'b1;
    force_count_index = index;
    @(posedge clk);
    force_count = 1'b0;
  endtask

  // ========================================================================
  // APB master
  // ========================================================================

  longint last_complete_cycle;
  int     last_wait_states;
  bit     abort_access;

  // Runs from one negedge to the negedge after the transfer completes
  task automatic apb_transfer(input bit write, input logic [19:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && !abort_access) begin
      @(negedge clk);
      waits++;
      if (waits > AccessLimit) begin
        $display("FAIL %swatchdog: access to %05h did not complete", Prefix, addr);
        $fatal(1);
      end
    end
    rdata               = prdata;
    error               = pslverr;
    last_wait_states    = waits;
    last_complete_cycle = cycle;
    if (abort_access) begin
      psel    = 1'b0;
      penable = 1'b0;
    end else begin
      check(waits >= 2, $sformatf("access to %05h with %0d wait states", addr, waits));
      check(
          error == m_exec_error, $sformatf(
          "%s %05h: pslverr %0b, expected %0b", write ? "write" : "read", addr, error, m_exec_error
          ));
      if (!write && !error) begin
        check(rdata == m_exec_rdata, $sformatf(
              "read %05h: %08h, expected %08h", addr, rdata, m_exec_rdata));
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, error);
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] rdata);
    bit error;
    apb_transfer(1'b0, addr, 32'd0, 4'h0, rdata, error);
  endtask

  task automatic apb_check(input logic [19:0] addr);
    logic [31:0] rdata;
    apb_read(addr, rdata);
  endtask

  // The model predicts the error, and the case list states it again
  task automatic expect_error(input bit write, input logic [19:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input string what);
    logic [31:0] rdata;
    bit          error;
    apb_transfer(write, addr, data, strb, rdata, error);
    check(error, $sformatf("%s: no pslverr", what));
  endtask

  task automatic expect_ok(input logic [19:0] addr, input logic [31:0] data, input string what);
    logic [31:0] rdata;
    bit          error;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, error);
    check(!error, $sformatf("%s: unexpected pslverr", what));
  endtask

  // ========================================================================
  // Helpers
  // ========================================================================

  function automatic logic [19:0] stream_addr(input int stream, input int word);
    return 20'h04000 + 20'(stream) * 20'h40 + 20'(word) * 20'd4;
  endfunction

  function automatic logic [19:0] path_addr(input int path, input int offset);
    return 20'h01000 + 20'(path) * 20'h80 + 20'(offset);
  endfunction

  function automatic logic [31:0] random_mode();
    logic [31:0] value;
    value        = $urandom & 32'h1F1F_FF0F;
    value[20:16] = 5'($urandom_range(NumPaths - 1));
    value[28:24] = 5'($urandom_range(NumPaths - 1));
    value[15:8]  = 8'($urandom_range(NumTemplates - 1));
    return value;
  endfunction

  function automatic logic [31:0] random_parity();
    logic [31:0] value;
    value        = '0;
    value[5:0]   = 6'($urandom_range(32));
    value[10:8]  = 3'($urandom_range(4));
    value[20:16] = 5'($urandom_range(NumContexts - 1));
    value[28:24] = 5'($urandom_range(NumContexts - 1));
    return value;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic do_reset();
    monitor_enable = 1'b0;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    @(negedge clk);
    commit_log.delete();
    commit_cycle_log.delete();
    commit_delay_log.delete();
    status_log.delete();
    cfg_cycle_log.delete();
    swq_read_log.delete();
    stat_read_log.delete();
    for (int port = 0; port < NumPorts; port++) swq_status[port] = '0;
    monitor_enable = 1'b1;
  endtask

  task automatic drain_cfg_check();
    wait_cycles(2);
    check(m_cfg_expected.size() == 0, $sformatf(
          "%0d configuration writes missing", m_cfg_expected.size()));
  endtask

  // ========================================================================
  // Tests
  // ========================================================================

  task automatic test_reset_values();
    do_reset();
    foreach (rw_addrs[i]) apb_check(rw_addrs[i]);
    for (logic [19:0] addr = 20'h0; addr <= 20'h0005C; addr += 4) begin
      if (spec_access(addr) != AccUnmapped) apb_check(addr);
    end
    for (int index = 0; index < GlobalCounts; index++) apb_check(20'h00100 + 20'(4 * index));
    check(clock_enable == '0, "clock_enable_o after reset");
    apb_check(20'h20004);
    apb_check(20'h24004);
    apb_check(20'h24424);
    check(stat_read_log.size() == 0, "statistics request from a high-word read");
    for (int path = 0; path < NumPaths; path++) begin
      for (int offset = 0; offset < 'h30; offset += 4) apb_check(path_addr(path, offset));
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int word = 0; word < 16; word++) apb_check(stream_addr(stream, word));
    end
    check(commit_log.size() == 0, "mode commit without a commit write");
    drain_cfg_check();
    finish_test("reset_values");
  endtask

  task automatic test_access_types();
    do_reset();

    // Read-write globals
    foreach (rw_addrs[i]) begin
      if (rw_addrs[i] == 20'h00018) begin
        apb_write(rw_addrs[i], 32'($urandom_range(65535, 1)));
      end else if (rw_addrs[i] == 20'h0003C) begin
        apb_write(rw_addrs[i], 32'($urandom_range(64, 1)));
      end else begin
        apb_write(rw_addrs[i], $urandom);
      end
      apb_check(rw_addrs[i]);
      apb_write(rw_addrs[i], 32'hFFFF_FFFF);
      apb_check(rw_addrs[i]);
    end

    // Read-only globals and counters
    foreach (ro_addrs[i]) begin
      expect_error(1'b1, ro_addrs[i], $urandom, 4'hF, $sformatf("write to RO %05h", ro_addrs[i]));
      apb_check(ro_addrs[i]);
    end
    for (int index = 0; index < NumGlobalCounts; index++) begin
      expect_error(1'b1, 20'h00100 + 20'(4 * index), $urandom, 4'hF, "write to a counter");
    end

    // Path registers of every path, SHIFT with its gain in range
    for (int path = 0; path < NumPaths; path++) begin
      for (int offset = 0; offset < 'h28; offset += 4) begin
        logic [31:0] value;
        value = $urandom;
        if (offset == 'h24) value[11:8] = 4'($urandom_range(8));
        apb_write(path_addr(path, offset), value);
      end
      expect_error(1'b1, path_addr(path, 'h28), $urandom, 4'hF, "write to RATE_NOW");
      expect_error(1'b1, path_addr(path, 'h2C), $urandom, 4'hF, "write to SRTT");
    end
    for (int path = 0; path < NumPaths; path++) begin
      for (int offset = 0; offset < 'h30; offset += 4) apb_check(path_addr(path, offset));
    end

    // Stream registers, read-write and read-only words
    for (int stream = 0; stream < NumStreams; stream++) begin
      apb_write(stream_addr(stream, 6), $urandom);
      apb_write(stream_addr(stream, 7), 32'hFFFF_FFFF);
      apb_write(stream_addr(stream, 2), 32'hFFFF_FFFF);
      for (int word = 10; word < 16; word++) begin
        if (word == 13) continue;
        expect_error(1'b1, stream_addr(stream, word), $urandom, 4'hF, "write to RO stream word");
      end
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int word = 0; word < 13; word++) apb_check(stream_addr(stream, word));
    end

    // Template window is write only
    for (int index = 0; index < 40; index++) begin
      logic [19:0] addr;
      addr = 20'h08000 + 20'($urandom_range(NumTemplates * 32 - 1)) * 20'd4;
      apb_write(addr, $urandom);
      expect_error(1'b0, addr, 32'd0, 4'h0, "template read");
    end
    apb_write(20'h08000, $urandom);
    apb_write(20'h08000 + 20'(NumTemplates * 128 - 4), $urandom);

    // Software queue registers: pops read as zero, windows are read only
    for (int port = 0; port < NumPorts; port++) begin
      logic [19:0] pop_addr;
      logic [19:0] window;
      pop_addr = port == 0 ? 20'h00054 : 20'h0005C;
      window   = 20'h10000 + 20'(port) * 20'h01000;
      apb_write(pop_addr, 32'hFFFF_FFFE);
      apb_check(pop_addr);
      apb_check(port == 0 ? 20'h00050 : 20'h00058);
      apb_check(window);
      apb_check(window + 20'h00FFC);
      expect_error(1'b1, window + 20'h00010, $urandom, 4'hF, "write to a software queue window");
    end

    // Address bits 1:0 are ignored
    apb_write(20'h0001C + 20'd3, 32'h0000_1234);
    apb_check(20'h0001C + 20'd2);

    drain_cfg_check();
    finish_test("access_types");
  endtask

  task automatic test_pslverr();
    int stream;
    do_reset();
    stream = NumStreams - 1;

    // Unmapped addresses
    foreach (unmapped_addrs[i]) begin
      expect_error(1'b0, unmapped_addrs[i], 32'd0, 4'h0, $sformatf(
                   "read of unmapped %05h", unmapped_addrs[i]));
      expect_error(1'b1, unmapped_addrs[i], 32'd0, 4'hF, $sformatf(
                   "write of unmapped %05h", unmapped_addrs[i]));
    end
    expect_error(1'b0, 20'h00100 + 20'(4 * GlobalCounts), 32'd0, 4'h0, "counter beyond");
    expect_error(1'b0, path_addr(0, 'h30), 32'd0, 4'h0, "path offset 0x30");
    expect_error(1'b1, path_addr(0, 'h30), 32'd1, 4'hF, "path offset 0x30");
    expect_error(1'b1, path_addr(0, 'h28), 32'd1, 4'hF, "write to RATE_NOW");
    expect_error(1'b1, path_addr(0, 'h2C), 32'd1, 4'hF, "write to SRTT");
    expect_error(1'b1, path_addr(0, 'h24), 32'h0000_0900, 4'hF, "SHIFT g 9");
    expect_ok(path_addr(0, 'h24), 32'h0000_080F, "SHIFT g 8, n 15");
    expect_error(1'b1, path_addr(0, 'h7C), 32'd1, 4'hF, "path offset 0x7C");
    expect_error(1'b1, path_addr(NumPaths, 'h4), 32'd1, 4'hF, "path beyond num_paths");
    expect_error(1'b0, path_addr(NumPaths, 'h0), 32'd1, 4'h0, "path read beyond num_paths");
    if (NumStreams * 'h40 < 'h4000) begin
      expect_error(1'b1, stream_addr(NumStreams, 1), 32'd1, 4'hF, "stream beyond num_streams");
      expect_error(1'b0, stream_addr(NumStreams, 0), 32'd0, 4'h0, "stream read beyond");
    end
    if (NumTemplates * 128 < 'h8000) begin
      expect_error(1'b1, 20'h08000 + 20'(NumTemplates * 128), 32'd1, 4'hF, "template beyond");
    end
    expect_error(1'b0, 20'h08000, 32'd0, 4'h0, "template read");

    // Byte strobes
    foreach (partial_strobes[i]) begin
      expect_error(1'b1, 20'h0001C, 32'h0000_0077, partial_strobes[i],
                   "partial strobe on PACER_LEAD");
      expect_error(1'b1, stream_addr(0, 6), 32'h0000_0077, partial_strobes[i],
                   "partial strobe on RATE");
      expect_error(1'b1, 20'h08004, 32'h0000_0077, partial_strobes[i],
                   "partial strobe on a template");
      expect_error(1'b1, path_addr(0, 4), 32'h0000_0077, partial_strobes[i],
                   "partial strobe on a path");
    end
    expect_error(1'b1, 20'h00010, 32'hFFFF_FFFF, 4'h1, "partial strobe on INT_STATUS");
    apb_check(20'h0001C);
    apb_check(stream_addr(0, 6));

    // Out-of-range values, whole word
    expect_error(1'b1, 20'h00018, 32'd0, 4'hF, "TICK_DIV 0");
    expect_error(1'b1, 20'h00018, 32'd65536, 4'hF, "TICK_DIV 65536");
    expect_error(1'b1, 20'h00018, 32'h8000_0001, 4'hF, "TICK_DIV with bit 31");
    expect_ok(20'h00018, 32'd1, "TICK_DIV 1");
    expect_ok(20'h00018, 32'd65535, "TICK_DIV 65535");
    apb_check(20'h00018);
    expect_error(1'b1, 20'h0003C, 32'd0, 4'hF, "EVENT_THRESHOLD 0");
    expect_error(1'b1, 20'h0003C, 32'd65, 4'hF, "EVENT_THRESHOLD 65");
    expect_error(1'b1, 20'h0003C, 32'h0000_0081, 4'hF, "EVENT_THRESHOLD 0x81");
    expect_error(1'b1, 20'h0003C, 32'h8000_0001, 4'hF, "EVENT_THRESHOLD with bit 31");
    expect_error(1'b1, 20'h0003C, 32'd5, 4'h7, "partial strobe on EVENT_THRESHOLD");
    apb_check(20'h0003C);
    expect_ok(20'h0003C, 32'd64, "EVENT_THRESHOLD 64");
    apb_check(20'h0003C);
    expect_ok(20'h0003C, 32'd1, "EVENT_THRESHOLD 1");
    apb_check(20'h0003C);

    // Statistics words are read only, and addresses outside the tables
    // are unmapped
    expect_error(1'b1, 20'h20000, 32'd1, 4'hF, "write to a stream statistics low word");
    expect_error(1'b1, 20'h20004, 32'd1, 4'hF, "write to a stream statistics high word");
    expect_error(1'b1, 20'h20000 + 20'(NumStreams - 1) * 20'h80 + 20'h48, 32'd1, 4'hF,
                 "write to the last stream statistics word");
    expect_error(1'b1, 20'h24000 + 20'(NumPaths - 1) * 20'h20 + 20'h10, 32'd1, 4'hF,
                 "write to the last path statistics word");
    expect_error(1'b1, 20'h24434, 32'd1, 4'hF, "write to the last port statistics word");
    expect_error(1'b1, 20'h24400, 32'd1, 4'h1, "partial strobe on a port statistics word");
    expect_error(1'b0, 20'h20050, 32'd0, 4'h0, "stream statistics counter 10");
    expect_error(1'b0, 20'h2007C, 32'd0, 4'h0, "stream statistics counter 15");
    expect_error(1'b0, 20'h24018, 32'd0, 4'h0, "path statistics counter 3");
    expect_error(1'b0, 20'h2441C, 32'd0, 4'h0, "port statistics counter 3");
    expect_error(1'b0, 20'h24440, 32'd0, 4'h0, "port statistics of port 2");
    if (NumStreams < 128) begin
      expect_error(1'b0, 20'h20000 + 20'(NumStreams) * 20'h80, 32'd0, 4'h0,
                   "stream statistics beyond num_streams");
    end
    if (NumPaths < 32) begin
      expect_error(1'b0, 20'h24000 + 20'(NumPaths) * 20'h20, 32'd0, 4'h0,
                   "path statistics beyond num_paths");
    end
    expect_error(1'b0, 20'h24800, 32'd0, 4'h0, "statistics region 0x24800");
    expect_error(1'b0, 20'h2FFFC, 32'd0, 4'h0, "statistics region 0x2FFFC");
    check(stat_read_log.size() == 0, "statistics request from a refused access");
    expect_error(1'b1, stream_addr(stream, 1), 32'd0, 4'hF, "SEGMENT 0");
    expect_error(1'b1, stream_addr(stream, 1), 32'd129, 4'hF, "SEGMENT 129");
    expect_error(1'b1, stream_addr(stream, 1), 32'h0000_0101, 4'hF, "SEGMENT 0x101");
    expect_ok(stream_addr(stream, 1), 32'd1, "SEGMENT 1");
    expect_ok(stream_addr(stream, 1), 32'd128, "SEGMENT 128");
    expect_error(1'b1, stream_addr(stream, 4), 32'd17, 4'hF, "RING_SLOTS 17");
    expect_ok(stream_addr(stream, 4), 32'd16, "RING_SLOTS 16");
    expect_error(1'b1, stream_addr(stream, 5), 32'd0, 4'hF, "RING_STRIDE 0");
    expect_error(1'b1, stream_addr(stream, 5), 32'd4096, 4'hF, "RING_STRIDE 4096");
    expect_ok(stream_addr(stream, 5), 32'd4095, "RING_STRIDE 4095");
    expect_ok(stream_addr(stream, 5), 32'd1, "RING_STRIDE 1");
    if (NumPaths < 32) begin
      expect_error(1'b1, stream_addr(stream, 8), 32'(NumPaths) << 16, 4'hF, "MODE path A");
      expect_error(1'b1, stream_addr(stream, 8), 32'(NumPaths) << 24, 4'hF, "MODE path B");
    end
    if (NumTemplates < 256) begin
      expect_error(1'b1, stream_addr(stream, 8), 32'(NumTemplates) << 8, 4'hF, "MODE template");
    end
    expect_ok(stream_addr(stream, 8), (32'(NumPaths - 1) << 16) | (32'(NumPaths - 1) << 24),
              "MODE last path");
    expect_error(1'b1, stream_addr(stream, 9), 32'd33, 4'hF, "MODE_PARITY k 33");
    expect_error(1'b1, stream_addr(stream, 9), 32'd5 << 8, 4'hF, "MODE_PARITY r 5");
    if (NumContexts < 32) begin
      expect_error(1'b1, stream_addr(stream, 9), 32'(NumContexts) << 16, 4'hF, "context A");
      expect_error(1'b1, stream_addr(stream, 9), 32'(NumContexts) << 24, 4'hF, "context B");
    end
    expect_ok(stream_addr(stream, 9), 32'd32 | (32'd4 << 8), "MODE_PARITY k 32, r 4");
    for (int word = 0; word < 12; word++) apb_check(stream_addr(stream, word));

    // Ring geometry while the stream is enabled
    expect_ok(stream_addr(stream, 0), 32'h0000_5501, "enable");
    for (int word = 1; word <= 5; word++) begin
      expect_error(1'b1, stream_addr(stream, word), 32'd2, 4'hF, "ring write while enabled");
    end
    expect_ok(stream_addr(stream, 6), 32'h1234_5678, "RATE while enabled");
    expect_ok(stream_addr(stream, 7), 32'h0000_0100, "RETENTION while enabled");
    expect_ok(stream_addr(stream, 8), 32'h0000_0001, "MODE while enabled");
    expect_ok(stream_addr(stream, 0), 32'h0000_5500, "disable");
    expect_ok(stream_addr(stream, 1), 32'd64, "SEGMENT after disable");

    // Registers of the software queues
    expect_error(1'b1, 20'h00050, 32'd0, 4'hF, "write to SWQ_STATUS0");
    expect_error(1'b1, 20'h00058, 32'd0, 4'hF, "write to SWQ_STATUS1");
    expect_error(1'b1, 20'h10000, 32'd1, 4'hF, "write to SWQ_DATA0");
    expect_error(1'b1, 20'h11FFC, 32'd1, 4'hF, "write to SWQ_DATA1");
    expect_error(1'b1, 20'h00054, 32'd1, 4'h1, "partial strobe on SWQ_POP0");
    expect_error(1'b1, 20'h00048, 32'd7, 4'h7, "partial strobe on PROBE_INTERVAL");
    check(swq_pop_count[0] == 0 && swq_pop_count[1] == 0, "pop from a refused write");
    check(swq_read_log.size() == 0, "queue read from a refused write");
    expect_ok(20'h00048, 32'hFFFF_FFFF, "PROBE_INTERVAL all ones");
    apb_check(20'h00048);

    // NEXT_SEQ while enabled or with a ring that is not empty
    m_status_table[stream]      = '0;
    m_status_table[stream].head = 32'd7;
    m_status_table[stream].tail = 32'd6;
    expect_error(1'b1, stream_addr(stream, 13), 32'd100, 4'hF,
                 "NEXT_SEQ with a packet in the ring");
    m_status_table[stream].tail = 32'd7;
    expect_ok(stream_addr(stream, 0), 32'h0000_0001, "enable");
    expect_error(1'b1, stream_addr(stream, 13), 32'd100, 4'hF, "NEXT_SEQ while enabled");
    expect_ok(stream_addr(stream, 0), 32'h0000_0000, "disable");
    expect_error(1'b1, stream_addr(stream, 13), 32'd100, 4'h3, "partial strobe on NEXT_SEQ");
    expect_ok(stream_addr(stream, 13), 32'd100, "NEXT_SEQ with an empty ring");
    apb_check(stream_addr(stream, 13));
    for (int word = 0; word < 13; word++) apb_check(stream_addr(stream, word));

    drain_cfg_check();
    finish_test("pslverr");
  endtask

  task automatic test_stream_readback();
    do_reset();

    // A first write leaves the other words at their reset values
    apb_write(stream_addr(1, 7), 32'hFFFF_FFFF);
    for (int word = 0; word < 13; word++) apb_check(stream_addr(1, word));

    for (int index = 0; index < 30 * NumStreams; index++) begin
      int          stream;
      int          word;
      logic [31:0] value;
      stream = $urandom_range(NumStreams - 1);
      word   = $urandom_range(9);
      value  = $urandom;
      case (word)
        0:       value[1] = 1'b0;
        1:       value = 32'($urandom_range(128, 1));
        4:       value = 32'($urandom_range(16));
        5:       value = 32'($urandom_range(4095, 1));
        8:       value = random_mode();
        9:       value = random_parity();
        default: ;
      endcase
      apb_write(stream_addr(stream, word), value);
      if ($urandom_range(3) == 0)
        apb_check(stream_addr($urandom_range(NumStreams - 1), $urandom_range(12)));
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int word = 0; word < 13; word++) apb_check(stream_addr(stream, word));
    end
    drain_cfg_check();
    finish_test("stream_readback");
  endtask

  function automatic mode_commit_t spec_commit(input int stream, input logic [31:0] mode,
                                               input logic [31:0] parity);
    mode_commit_t expected;
    expected                     = '0;
    expected.stream              = StreamW'(stream);
    expected.mode.ip_version     = mode[0] ? IpV6 : IpV4;
    expected.mode.vlan           = mode[1];
    expected.mode.two_path       = mode[2];
    expected.mode.overflow       = mode[3] ? OvfBackpressure : OvfDropOldest;
    expected.mode.template_index = mode[15:8];
    expected.mode.path_a         = mode[20:16];
    expected.mode.path_b         = mode[28:24];
    expected.mode.k              = parity[5:0];
    expected.mode.r              = parity[10:8];
    expected.mode.ctx_a          = parity[20:16];
    expected.mode.ctx_b          = parity[28:24];
    return expected;
  endfunction

  // A refused commit (commit_refuse set) completes with pslverr three
  // cycles earlier, sends no bus write and leaves every word as it was
  task automatic commit_and_check(input int stream, input logic [31:0] ctrl, input int delay);
    mode_commit_t expected;
    int           commits;
    int           cfg_writes;
    bit           written;
    int           waits;
    expected         = spec_commit(stream, m_stream[stream][8], m_stream[stream][9]);
    written          = m_written[stream];
    commit_delay_max = delay;
    commits          = commit_log.size();
    cfg_writes       = cfg_cycle_log.size();
    apb_write(stream_addr(stream, 0), ctrl | 32'h2);
    check(commit_log.size() == commits + 1, "commit write without one mode commit");
    if (commit_log.size() == commits + 1) begin
      // The access is held exactly as long as the handshake waits
      waits = InputWait + (commit_refuse ? 4 : 7) + commit_delay_log[commits] + (written ? 0 : 13);
      check(last_wait_states == waits, $sformatf(
            "commit with a wait of %0d took %0d wait states, expected %0d",
            commit_delay_log[commits],
            last_wait_states,
            waits
            ));
      check(commit_log[commits] == expected, $sformatf(
            "stream %0d committed %h, expected %h", stream, commit_log[commits], expected));
      check(last_complete_cycle > commit_cycle_log[commits],
            "commit write completed before the handshake");
      if (commit_refuse) begin
        check(cfg_cycle_log.size() == cfg_writes, "bus write for a refused commit");
      end else begin
        check(cfg_cycle_log.size() == cfg_writes + 1, "commit write without one CTRL bus write");
        if (cfg_cycle_log.size() == cfg_writes + 1) begin
          check(cfg_cycle_log[cfg_writes] > commit_cycle_log[commits],
                "CTRL bus write before the commit handshake");
        end
      end
    end
    // The first-write fill runs before the commit, refused or not
    m_written[stream] = 1'b1;
    for (int word = 0; word < 13; word++) apb_check(stream_addr(stream, word));
  endtask

  task automatic test_mode_commit();
    do_reset();

    // Commit on a stream never written commits the reset mode
    commit_and_check(0, 32'h0000_0000, 0);

    // Long hold: the access waits for the handshake
    apb_write(stream_addr(1, 8), random_mode());
    apb_write(stream_addr(1, 9), random_parity());
    commit_delay_max = 0;
    commit_and_check(1, 32'h0000_A101, 0);
    for (int delay = 1; delay < 40; delay += 13) begin
      apb_write(stream_addr(1, 8), random_mode());
      commit_and_check(1, 32'h0000_0001, delay);
    end

    // A CTRL write without the commit bit sends no commit
    begin
      int commits;
      commits = commit_log.size();
      apb_write(stream_addr(1, 0), 32'h0000_3300);
      check(commit_log.size() == commits, "mode commit without the commit bit");
      apb_check(stream_addr(1, 0));
      apb_check(stream_addr(1, 10));
    end

    // Random streams, modes and delays
    for (int index = 0; index < 40; index++) begin
      int stream;
      stream = $urandom_range(NumStreams - 1);
      if ($urandom_range(1) != 0) apb_write(stream_addr(stream, 8), random_mode());
      if ($urandom_range(1) != 0) apb_write(stream_addr(stream, 9), random_parity());
      commit_and_check(stream, {16'd0, 8'($urandom), 7'd0, 1'($urandom)}, $urandom_range(12));
    end

    // Enabled by a commit, so ring writes are refused after it
    commit_and_check(2, 32'h0000_0001, 3);
    expect_error(1'b1, stream_addr(2, 4), 32'd3, 4'hF, "RING_SLOTS after enabling commit");
    commit_and_check(2, 32'h0000_0000, 3);
    expect_ok(stream_addr(2, 4), 32'd3, "RING_SLOTS after disabling commit");

    drain_cfg_check();
    finish_test("mode_commit");
  endtask

  task automatic test_status_read();
    do_reset();
    for (int stream = 0; stream < NumStreams; stream++) begin
      m_status_table[stream] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    foreach (status_delays[i]) begin
      status_delay_max = status_delays[i];
      for (int index = 0; index < 30; index++) begin
        int stream;
        int word;
        int requests;
        stream   = $urandom_range(NumStreams - 1);
        word     = $urandom_range(15, 13);
        requests = status_log.size();
        apb_check(stream_addr(stream, word));
        check(status_log.size() == requests + 1, "status read without one request");
        if (status_log.size() == requests + 1) begin
          check(status_log[requests] == stream, "status request for the wrong stream");
        end
      end
    end
    // STATUS itself needs no request
    begin
      int requests;
      requests = status_log.size();
      apb_check(stream_addr(0, 12));
      check(status_log.size() == requests, "STATUS read sent a status request");
    end
    finish_test("status_read");
  endtask

  task automatic test_tod_latch();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] high_now;
    do_reset();
    apb_check(20'h00024);
    for (int index = 0; index < 20; index++) begin
      apb_read(20'h00020, low);
      wait_cycles($urandom_range(20));
      apb_read(20'h00024, high);
      check(high == m_tod_high, "TOD_HI differs from the latched word");
    end

    // The latch holds while the time moves on
    apb_read(20'h00020, low);
    high_now = m_tod_high;
    wait_cycles(300);
    check(time_now.tod[63:32] != high_now, "time of day did not move past the latched word");
    apb_read(20'h00024, high);
    check(high == high_now, "TOD_HI followed the time of day");
    finish_test("tod_latch");
  endtask

  task automatic test_event_order();
    logic [31:0] value;
    do_reset();

    // Empty queue
    apb_check(20'h00030);
    apb_check(20'h00034);
    apb_check(20'h00038);

    // Directed fill below full, then drain in order
    event_rate = 100;
    wait_cycles(EventDepth - 3);
    event_rate = 0;
    wait_cycles(2);
    apb_check(20'h00038);
    while (m_events.size() != 0) begin
      apb_check(20'h00030);
      apb_check(20'h00034);
    end
    apb_read(20'h00034, value);
    check(value == 32'd0, "EVENT_HI of an empty queue");
    apb_check(20'h00038);

    // Random events, counter pulses and reads
    event_rate = 10;
    count_rate = 10;
    for (int index = 0; index < 400; index++) begin
      case ($urandom_range(
          4
      ))
        0:       apb_check(20'h00030);
        1, 2:    apb_check(20'h00034);
        3:       apb_check(20'h00100 + 20'(4 * $urandom_range(NumGlobalCounts - 1)));
        default: apb_check(20'h00038);
      endcase
    end
    event_rate = 0;
    count_rate = 0;
    wait_cycles(2);
    for (int index = 0; index < NumGlobalCounts; index++) apb_check(20'h00100 + 20'(4 * index));
    while (m_events.size() != 0) apb_check(20'h00034);
    apb_check(20'h00038);
    finish_test("event_order");
  endtask

  task automatic test_event_overflow();
    event_t        extra;
    logic   [31:0] value;
    logic   [31:0] lost_before;
    do_reset();

    // Overfill by five
    event_rate = 100;
    wait_cycles(EventDepth + 5);
    event_rate = 0;
    wait_cycles(2);
    apb_read(20'h00038, value);
    check(value == (32'h8000_0000 | 32'(EventDepth)), "EVENT_STATUS after overflow");
    apb_read(20'h00100 + 20'(4 * int'(CntEventsLost)), value);
    check(value == 32'd5, "EVENTS_LOST after five lost events");
    apb_check(20'h00010);

    // Overflow flags clear separately
    apb_write(20'h00038, 32'h8000_0000);
    apb_check(20'h00038);
    apb_check(20'h00010);
    apb_write(20'h00010, 32'h0000_0003);
    apb_check(20'h00010);

    // A loss in the cycle of a clear sets the flag again
    extra.kind   = EvDropWrite;
    extra.stream = '0;
    extra.number = 32'hDEAD_0001;
    fork
      apb_write(20'h00010, 32'h0000_0002);
      inject_event_in_access(extra);
    join
    apb_read(20'h00010, value);
    check(value[1], "INT_STATUS overflow cleared in the cycle of a loss");
    fork
      apb_write(20'h00038, 32'h8000_0000);
      inject_event_in_access(extra);
    join
    apb_read(20'h00038, value);
    check(value[31], "EVENT_STATUS overflow cleared in the cycle of a loss");
    apb_write(20'h00038, 32'h8000_0000);
    apb_write(20'h00010, 32'h0000_0002);
    apb_check(20'h00038);
    apb_check(20'h00010);

    // A pop of a full queue makes room for an event of the same cycle
    lost_before  = m_count[CntEventsLost];
    extra.kind   = EvUnrecoverable;
    extra.stream = StreamW'(NumStreams - 1);
    extra.number = 32'hCAFE_0001;
    fork
      apb_check(20'h00034);
      inject_event_in_access(extra);
    join
    wait_cycles(2);
    apb_check(20'h00038);
    apb_read(20'h00100 + 20'(4 * int'(CntEventsLost)), value);
    check(value == lost_before, "event lost although the same cycle popped the queue");

    // A full queue without a pop loses it
    fork
      apb_check(20'h00030);
      inject_event_in_access(extra);
    join
    apb_check(20'h00100 + 20'(4 * int'(CntEventsLost)));

    // Drain and check order, the extra event is last
    while (m_events.size() > 1) begin
      apb_check(20'h00030);
      apb_check(20'h00034);
    end
    apb_read(20'h00030, value);
    check(value == 32'hCAFE_0001, "extra event not at the tail");
    apb_check(20'h00034);
    apb_check(20'h00038);
    finish_test("event_overflow");
  endtask

  task automatic test_counters();
    logic [31:0] value;
    do_reset();
    count_rate = 30;
    for (int index = 0; index < 300; index++) begin
      apb_check(20'h00100 + 20'(4 * $urandom_range(NumGlobalCounts - 1)));
    end
    count_rate = 0;
    wait_cycles(2);
    for (int index = 0; index < NumGlobalCounts; index++) apb_check(20'h00100 + 20'(4 * index));

    // A pulse in the access cycle is counted after the read
    for (int index = 0; index < NumGlobalCounts; index++) begin
      if (index == int'(CntEventsLost)) continue;
      fork
        apb_read(20'h00100 + 20'(4 * index), value);
        inject_count_in_access(index);
      join
      apb_check(20'h00100 + 20'(4 * index));
    end

    // Wrap from all ones. Verilator 5.052 fails on a force of a whole
    // unpacked array, and the standard allows no force of one element, so
    // the preset differs by tool.
    m_count[CntStrayReadResp] = 32'hFFFF_FFFF;
`ifdef VERILATOR
    force u_dut.u_events.counts_q[CntStrayReadResp] = 32'hFFFF_FFFF;
    @(negedge clk);
    release u_dut.u_events.counts_q[CntStrayReadResp];
`else
    force u_dut.u_events.counts_q = m_count;
    @(negedge clk);
    release u_dut.u_events.counts_q;
`endif
    apb_check(20'h00100 + 20'(4 * int'(CntStrayReadResp)));
    fork
      begin
        @(posedge clk);
        force_count       = 1'b1;
        force_count_index = int'(CntStrayReadResp);
        @(posedge clk);
        force_count = 1'b0;
      end
    join
    wait_cycles(2);
    apb_read(20'h00100 + 20'(4 * int'(CntStrayReadResp)), value);
    check(value == 32'd0, "counter did not wrap to zero");
    finish_test("counters");
  endtask

  task automatic test_interrupt();
    logic   [31:0] value;
    event_t        single;
    do_reset();

    // Causes without mask leave irq low
    single.kind   = EvDropOldest;
    single.stream = '0;
    single.number = 32'd7;
    fork
      apb_check(20'h00000);
      inject_event_in_access(single);
    join
    wait_cycles(3);
    apb_check(20'h00010);
    check(irq == 1'b0, "irq without mask");

    // Pending event raises irq through the mask
    apb_write(20'h00014, 32'h1);
    wait_cycles(3);
    check(irq == 1'b1, "irq for a pending event");
    apb_write(20'h00010, 32'h1);
    apb_check(20'h00010);
    check(irq == 1'b1, "level cause cleared while the queue is not empty");
    apb_check(20'h00034);
    wait_cycles(3);
    check(irq == 1'b0, "irq after the queue drained");

    // DRAM error cause from either counter
    apb_write(20'h00014, 32'h4);
    fork
      apb_check(20'h00000);
      inject_count_in_access(int'(CntWriteError));
    join
    wait_cycles(3);
    check(irq == 1'b1, "irq for a write error");
    apb_write(20'h00010, 32'h4);
    wait_cycles(3);
    check(irq == 1'b0, "irq after W1C of the DRAM error cause");
    fork
      apb_check(20'h00000);
      inject_count_in_access(int'(CntReadError));
    join
    wait_cycles(3);
    check(irq == 1'b1, "irq for a read error");

    // A cause in the cycle of its clear stays set
    fork
      apb_write(20'h00010, 32'h4);
      inject_count_in_access(int'(CntReadError));
    join
    apb_read(20'h00010, value);
    check(value[2] == 1'b1, "cause cleared in the cycle it was set");
    apb_write(20'h00010, 32'h4);
    apb_check(20'h00010);

    // Overflow cause
    apb_write(20'h00014, 32'h2);
    event_rate = 100;
    wait_cycles(EventDepth + 2);
    event_rate = 0;
    wait_cycles(3);
    check(irq == 1'b1, "irq for an overflow");
    apb_write(20'h00010, 32'h2);
    wait_cycles(3);
    check(irq == 1'b0, "irq after W1C of the overflow cause");

    // Random traffic with every cause masked in and out
    event_rate = 5;
    count_rate = 2;
    for (int index = 0; index < 300; index++) begin
      case ($urandom_range(
          5
      ))
        0:       apb_write(20'h00014, 32'($urandom_range(511)));
        1:       apb_write(20'h00010, 32'($urandom_range(511)));
        2:       apb_check(20'h00034);
        3:       apb_write(20'h00038, $urandom);
        default: apb_check(20'h00010);
      endcase
    end
    event_rate = 0;
    count_rate = 0;
    wait_cycles(3);
    for (int index = 0; index < NumGlobalCounts; index++) apb_check(20'h00100 + 20'(4 * index));
    finish_test("interrupt");
  endtask

  task automatic check_reset_outputs(input string where);
    check(pready == 1'b1 && pslverr == 1'b1, $sformatf("%s: APB outputs in reset", where));
    check(irq == 1'b0, $sformatf("%s: irq in reset", where));
    check(!mode_commit_valid && !status_req_valid && !cfg_wr_valid, $sformatf(
          "%s: valid outputs in reset", where));
  endtask

  // Reset arrives in the middle of a cycle, the access is dropped, and the
  // next access starts its setup phase in the first cycle after reset.
  task automatic reset_during(input string where);
    #2;
    rst_n          = 1'b0;
    monitor_enable = 1'b0;
    #1;
    check_reset_outputs(where);
    abort_access = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check_reset_outputs(where);
    @(negedge clk);
    check_reset_outputs(where);
    commit_log.delete();
    commit_cycle_log.delete();
    commit_delay_log.delete();
    status_log.delete();
    cfg_cycle_log.delete();
    rst_n          = 1'b1;
    monitor_enable = 1'b1;
  endtask

  task automatic test_reset_mid_access();
    logic [31:0] value;
    do_reset();
    apb_write(20'h00014, 32'h7);
    apb_write(stream_addr(3, 8), random_mode());

    // During a mode commit handshake
    commit_delay_max = 1000;
    fork
      apb_write(stream_addr(3, 0), 32'h0000_0003);
      begin
        wait_cycles(6);
        check(mode_commit_valid, "commit not waiting before reset");
        reset_during("commit");
      end
    join
    abort_access = 1'b0;
    apb_read(20'h00000, value);
    check(value == 32'h4A53_0100, "ID in the first access after reset");
    for (int word = 0; word < 13; word++) apb_check(stream_addr(3, word));
    apb_check(20'h00014);
    commit_delay_max = 2;
    commit_and_check(3, 32'h1, 2);

    // During a status read
    status_delay_max = 1000;
    fork
      apb_check(stream_addr(4, 13));
      begin
        wait_cycles(4);
        check(status_req_valid, "status request not waiting before reset");
        reset_during("status read");
      end
    join
    abort_access     = 1'b0;
    status_delay_max = 0;
    apb_write(20'h0001C, 32'h0000_0123);
    apb_check(20'h0001C);

    // During the wait state of a plain write, then a write first
    fork
      apb_write(20'h0000C, 32'h5555_AAAA);
      begin
        @(negedge clk);
        reset_during("plain write");
      end
    join
    abort_access = 1'b0;
    apb_write(20'h0000C, 32'h0F0F_0F0F);
    apb_check(20'h0000C);

    // During a stream fill
    fork
      apb_write(stream_addr(5, 6), 32'h1111_2222);
      begin
        wait_cycles(5);
        reset_during("stream fill");
      end
    join
    abort_access = 1'b0;
    for (int word = 0; word < 13; word++) apb_check(stream_addr(5, word));

    // With events queued and causes set
    event_rate = 100;
    wait_cycles(5);
    event_rate = 0;
    fork
      apb_check(20'h00034);
      begin
        @(negedge clk);
        reset_during("event read");
      end
    join
    abort_access = 1'b0;
    apb_check(20'h00038);
    apb_check(20'h00010);
    apb_check(20'h00100 + 20'(4 * int'(CntEventsLost)));
    drain_cfg_check();
    finish_test("reset_mid_access");
  endtask

  // Figures of the unit without its input register, which adds InputWait
  task automatic expect_waits(input int expected, input string what);
    check(last_wait_states == expected + InputWait, $sformatf(
          "%s: %0d wait states, expected %0d", what, last_wait_states, expected + InputWait));
  endtask

  task automatic test_wait_states();
    do_reset();
    m_status_table[2]    = '0;
    status_rsp_delay_max = 0;
    commit_delay_max = 0;
    status_delay_max = 0;
    apb_check(20'h00000);
    expect_waits(1, "global read");
    apb_write(20'h0001C, 32'd100);
    expect_waits(1, "global write");
    expect_error(1'b0, 20'h00008, 32'd0, 4'h0, "unmapped read");
    expect_waits(1, "error");
    apb_check(stream_addr(2, 6));
    expect_waits(1, "stream read before the first write");
    apb_write(stream_addr(2, 6), 32'd5);
    expect_waits(14, "first stream write");
    apb_write(stream_addr(2, 7), 32'd5);
    expect_waits(1, "stream write");
    apb_check(stream_addr(2, 7));
    expect_waits(2, "stream read");
    apb_check(stream_addr(2, 12));
    expect_waits(1, "STATUS read");
    apb_write(stream_addr(2, 0), 32'h2);
    expect_waits(7, "commit with ready at once");
    apb_check(stream_addr(2, 13));
    expect_waits(2, "status read with ready and response at once");
    apb_write(stream_addr(2, 13), 32'd9);
    expect_waits(2, "NEXT_SEQ write with ready and response at once");
    apb_check(20'h10008);
    expect_waits(1 + SwqDelay, "software queue read");
    apb_check(20'h11008);
    expect_waits(1 + SwqDelay, "software queue read");
    status_rsp_delay_max = 4;
    finish_test("wait_states");
  endtask


  // ========================================================================
  // Retransmission registers
  // ========================================================================

  task automatic test_swq_window();
    int reads;
    do_reset();
    for (int port = 0; port < NumPorts; port++) m_swq_salt[port] = $urandom;

    // Every word of both windows
    for (int port = 0; port < NumPorts; port++) begin
      for (int word = 0; word < 1024; word += 1 + 7 * int'(Cfg.num_streams < 16)) begin
        reads = swq_read_log.size();
        apb_check(20'h10000 + 20'(port) * 20'h01000 + 20'(4 * word));
        check(swq_read_log.size() == reads + 1, "window read without one queue read");
        if (swq_read_log.size() == reads + 1) begin
          check(swq_read_log[reads] == port * 1024 + word, $sformatf(
                "window read of port %0d word %0d went to %0d", port, word, swq_read_log[reads]));
        end
      end
    end

    // Random reads among other traffic
    event_rate = 10;
    count_rate = 10;
    unrec_rate = 10;
    for (int index = 0; index < 200; index++) begin
      case ($urandom_range(
          3
      ))
        0: apb_check(20'h10000 + 20'($urandom_range(NumPorts * 1024 - 1)) * 20'd4);
        1: apb_check(20'h00034);
        2: apb_check(20'h00050 + 20'(8 * $urandom_range(NumPorts - 1)));
        default: begin
          m_swq_salt[$urandom_range(NumPorts-1)] = $urandom;
          apb_check(20'h10000 + 20'($urandom_range(NumPorts * 1024 - 1)) * 20'd4);
        end
      endcase
    end
    event_rate = 0;
    count_rate = 0;
    unrec_rate = 0;
    wait_cycles(4);
    while (m_events.size() != 0) apb_check(20'h00034);
    drain_cfg_check();
    finish_test("swq_window");
  endtask

  task automatic test_swq_pop();
    do_reset();
    for (int index = 0; index < 100; index++) begin
      int          port;
      logic [31:0] data;
      port = $urandom_range(NumPorts - 1);
      data = $urandom;
      if (index < 4) data[0] = index[0];
      set_swq_status(port, $urandom_range(255));
      apb_write(port == 0 ? 20'h00054 : 20'h0005C, data);
      apb_check(port == 0 ? 20'h00050 : 20'h00058);
      apb_check(port == 0 ? 20'h00054 : 20'h0005C);
    end
    wait_cycles(2);
    for (int port = 0; port < NumPorts; port++) begin
      check(swq_pop_count[port] == m_swq_pops_expected[port], $sformatf(
            "port %0d: %0d pops, expected %0d", port, swq_pop_count[port], m_swq_pops_expected[port]
            ));
    end
    drain_cfg_check();
    finish_test("swq_pop");
  endtask

  task automatic test_swq_interrupt();
    logic [31:0] value;
    do_reset();
    for (int port = 0; port < NumPorts; port++) begin
      int cause;
      cause = 3 + port;
      apb_write(20'h00014, 32'h0);
      set_swq_status(port, 1);
      wait_cycles(3);
      apb_read(20'h00010, value);
      check(value[cause], $sformatf("cause %0d not raised", cause));
      check(irq == 1'b0, $sformatf("irq for cause %0d without mask", cause));
      apb_write(20'h00014, 32'(1 << cause));
      wait_cycles(2);
      check(irq == 1'b1, $sformatf("no irq for cause %0d", cause));
      apb_write(20'h00010, 32'(1 << cause));
      apb_read(20'h00010, value);
      check(value[cause], $sformatf("level cause %0d cleared by W1C", cause));
      apb_write(20'h00014, 32'h0);
      wait_cycles(2);
      check(irq == 1'b0, $sformatf("irq for cause %0d after masking", cause));
      apb_write(20'h00014, 32'h1F);
      set_swq_status(port, 0);
      wait_cycles(3);
      check(irq == 1'b0, $sformatf("irq after queue %0d emptied", port));
      apb_read(20'h00010, value);
      check(!value[cause], $sformatf("cause %0d after the queue emptied", cause));
    end

    // Random frame counts with the mask changing
    for (int index = 0; index < 200; index++) begin
      case ($urandom_range(
          3
      ))
        0:       set_swq_status($urandom_range(NumPorts - 1), $urandom_range(2));
        1:       apb_write(20'h00014, 32'($urandom_range(31)));
        2:       apb_write(20'h00010, $urandom);
        default: apb_check(20'h00010);
      endcase
    end
    for (int port = 0; port < NumPorts; port++) set_swq_status(port, 0);
    wait_cycles(3);
    finish_test("swq_interrupt");
  endtask

  // Unrecoverable events wait on a full queue, so none is lost
  task automatic test_unrec_wait();
    int          sent;
    int          seen;
    int          waited;
    logic [31:0] value;
    logic [31:0] lost_before;
    do_reset();
    unrec_sent.delete();
    unrec_serial = 0;

    // Fill with unrecoverable events only, then keep one waiting
    unrec_rate   = 100;
    wait_cycles(3 * EventDepth);
    check(unrec_valid && !unrec_ready, "unrecoverable event not waiting at a full queue");
    waited = 0;
    repeat (20) begin
      @(negedge clk);
      if (unrec_valid && !unrec_ready) waited++;
    end
    check(waited == 20, "unrec_ready rose on a full queue");

    // Drop events meet the full queue and are lost
    lost_before = m_count[CntEventsLost];
    event_rate  = 100;
    wait_cycles(10);
    event_rate = 0;
    wait_cycles(2);
    apb_read(20'h00100 + 20'(4 * int'(CntEventsLost)), value);
    check(value == lost_before + 10, $sformatf(
          "EVENTS_LOST %0d after ten drops at a full queue, expected %0d", value, lost_before + 10
          ));
    apb_read(20'h00038, value);
    check(value[31] && value[15:0] == 16'(EventDepth), "EVENT_STATUS after losses");

    // Drain with unrecoverable events still arriving, then stop them
    seen = 0;
    for (int index = 0; index < 3 * EventDepth; index++) begin
      apb_read(20'h00030, value);
      check(value == 32'(seen), $sformatf("unrecoverable number %0d, expected %0d", value, seen));
      apb_check(20'h00034);
      seen++;
      if (index == 2 * EventDepth) unrec_rate = 0;
    end
    wait_cycles(3);
    while (m_events.size() != 0) begin
      apb_read(20'h00030, value);
      check(value == 32'(seen), $sformatf("unrecoverable number %0d, expected %0d", value, seen));
      apb_check(20'h00034);
      seen++;
    end
    sent = unrec_sent.size() + int'(unrec_valid);
    check(seen == unrec_serial && seen == sent, $sformatf(
          "%0d unrecoverable events read, %0d sent", seen, unrec_serial));
    apb_check(20'h00038);
    finish_test("unrec_wait");
  endtask

  // Unrecoverable and drop event in one cycle, with 2, 1 and 0 entries free
  task automatic test_unrec_and_drop();
    event_t        drop;
    logic   [31:0] value;
    do_reset();
    drop.kind   = EvDropOldest;
    drop.stream = 7'd1;
    drop.count  = EventCountW'(1);
    for (int free = 2; free >= 0; free--) begin
      while (m_events.size() != 0) apb_check(20'h00034);
      force_event_data.kind   = EvDropWrite;
      force_event_data.stream = '0;
      force_event_data.count  = EventCountW'(1);
      @(posedge clk);
      force_event = 1'b1;
      for (int fill = 0; fill < EventDepth - free; fill++) begin
        force_event_data.number = 32'(fill);
        @(posedge clk);
      end
      force_event = 1'b0;
      wait_cycles(2);
      check(m_events.size() == EventDepth - free, "queue not filled as intended");

      // Both sources in the same cycle
      drop.number = 32'hD000_0000 + 32'(free);
      @(posedge clk);
      force_event_data = drop;
      force_event      = 1'b1;
      unrec_rate       = 100;
      @(posedge clk);
      check(event_valid && unrec_valid, "the two events not in one cycle");
      force_event = 1'b0;
      unrec_rate  = 0;
      wait_cycles(3);
      apb_read(20'h00038, value);
      check(value[15:0] == 16'(EventDepth - free + ((free > 0) ? 1 : 0) + ((free > 1) ? 1 : 0)),
            $sformatf("level %0d after both events with %0d free", value[15:0], free));
      check(value[31] == (free < 2), $sformatf("overflow %0b with %0d free", value[31], free));
      apb_write(20'h00038, 32'h8000_0000);
      apb_write(20'h00010, 32'h2);

      // The entries behind the fill are read in order
      for (int index = 0; index < EventDepth - free; index++) apb_check(20'h00034);
      if (free == 2) begin
        apb_read(20'h00034, value);
        check(value[18:16] == 3'(EvUnrecoverable), "unrecoverable event not first");
        apb_read(20'h00034, value);
        check(value[18:16] == 3'(EvDropOldest), "drop event not second");
      end
      wait_cycles(3);
      while (m_events.size() != 0) apb_check(20'h00034);
      while (unrec_valid) wait_cycles(1);
    end
    apb_check(20'h00100 + 20'(4 * int'(CntEventsLost)));
    finish_test("unrec_and_drop");
  endtask

  // Each kind of access held as long as the specification allows
  task automatic test_pready_bound();
    int worst;
    do_reset();
    delay_fixed          = 1'b1;
    commit_delay_max     = 32;
    status_delay_max     = 32;
    status_rsp_delay_max = 4;
    event_rate           = 20;
    unrec_rate           = 20;
    count_rate           = 20;
    m_status_table[3]    = '0;

    apb_write(stream_addr(3, 0), 32'h0000_0002);
    expect_waits(PreadyLowMax - InputWait, "commit on the first write at the longest handshake");
    worst = last_wait_states;
    commit_and_check(3, 32'h0000_0001, 32);
    apb_check(stream_addr(3, 14));
    expect_waits(2 + 32 + 4, "status read at the longest latency");
    expect_error(1'b1, stream_addr(3, 13), 32'd5, 4'hF, "NEXT_SEQ while enabled");
    apb_write(stream_addr(3, 0), 32'h0000_0000);
    apb_write(stream_addr(3, 13), 32'd5);
    expect_waits(2 + 32 + 4, "NEXT_SEQ write at the longest latency");
    apb_check(20'h11FFC);
    expect_waits(1 + SwqDelay, "software queue read");

    // Random accesses of every kind, none beyond the bound
    for (int index = 0; index < 60; index++) begin
      int stream;
      stream = $urandom_range(NumStreams - 1);
      case ($urandom_range(
          3
      ))
        0:       apb_write(stream_addr(stream, 0), 32'h0000_0002);
        1:       apb_check(stream_addr(stream, $urandom_range(15, 13)));
        2:       apb_check(20'h10000 + 20'($urandom_range(NumPorts * 1024 - 1)) * 20'd4);
        default: apb_check(20'h00034);
      endcase
      if (last_wait_states > worst) worst = last_wait_states;
    end
    check(worst <= PreadyLowMax, $sformatf("%0d wait states, bound %0d", worst, PreadyLowMax));
    delay_fixed          = 1'b0;
    event_rate           = 0;
    unrec_rate           = 0;
    count_rate           = 0;
    commit_delay_max     = 4;
    status_delay_max     = 4;
    status_rsp_delay_max = 4;
    wait_cycles(3);
    while (m_events.size() != 0) apb_check(20'h00034);
    drain_cfg_check();
    finish_test("pready_bound");
  endtask

  task automatic test_next_seq();
    do_reset();
    for (int index = 0; index < 80; index++) begin
      int stream;
      stream = $urandom_range(NumStreams - 1);
      m_status_table[stream].head = $urandom_range(3);
      m_status_table[stream].tail = $urandom_range(3);
      case ($urandom_range(
          3
      ))
        0:       apb_write(stream_addr(stream, 0), 32'($urandom_range(1)));
        1:       apb_check(stream_addr(stream, 13));
        default: apb_write(stream_addr(stream, 13), $urandom);
      endcase
    end
    drain_cfg_check();
    finish_test("next_seq");
  endtask

  // The C program prints the header's values, which must match jsn_pkg
  task automatic test_header();
    string        path;
    int           file;
    string        name;
    logic  [31:0] value;
    logic  [31:0] expected[string];
    int           seen;
    do_reset();

    expected["RegId"]               = 32'(RegId);
    expected["RegConfig"]           = 32'(RegConfig);
    expected["RegClockEnable"]      = 32'(RegClockEnable);
    expected["RegIntStatus"]        = 32'(RegIntStatus);
    expected["RegIntMask"]          = 32'(RegIntMask);
    expected["RegTickDiv"]          = 32'(RegTickDiv);
    expected["RegPacerLead"]        = 32'(RegPacerLead);
    expected["RegTodLo"]            = 32'(RegTodLo);
    expected["RegTodHi"]            = 32'(RegTodHi);
    expected["RegEventLo"]          = 32'(RegEventLo);
    expected["RegEventHi"]          = 32'(RegEventHi);
    expected["RegEventStatus"]      = 32'(RegEventStatus);
    expected["RegReportPort"]       = 32'(RegReportPort);
    expected["RegGroupTimeout"]     = 32'(RegGroupTimeout);
    expected["RegProbeInterval"]    = 32'(RegProbeInterval);
    expected["RegSwqStatus0"]       = 32'(RegSwqStatus0);
    expected["RegSwqPop0"]          = 32'(RegSwqPop0);
    expected["RegSwqStatus1"]       = 32'(RegSwqStatus1);
    expected["RegSwqPop1"]          = 32'(RegSwqPop1);
    expected["RegCountBase"]        = 32'(RegCountBase);
    expected["JsnIdValue"]          = JsnIdValue;
    expected["NumGlobalCounts"]     = 32'(NumGlobalCounts);
    expected["RegGuardCountBase"]   = 32'(RegGuardCountBase);
    expected["NumGuardCounts"]      = 32'(NumGuardCounts);
    expected["GuardResets"]         = 32'(GuardResets);
    expected["GuardAwHeld"]         = 32'(GuardAwHeld);
    expected["GuardArHeld"]         = 32'(GuardArHeld);
    expected["GuardWHeld"]          = 32'(GuardWHeld);
    expected["GuardWZero"]          = 32'(GuardWZero);
    expected["GuardBDrained"]       = 32'(GuardBDrained);
    expected["GuardRDrained"]       = 32'(GuardRDrained);
    expected["GuardEgressHeld0"]    = 32'(GuardEgressHeld0);
    expected["GuardEgressHeld1"]    = 32'(GuardEgressHeld1);
    expected["GuardAbort0"]         = 32'(GuardAbort0);
    expected["GuardAbort1"]         = 32'(GuardAbort1);
    expected["GuardIngestDrop"]     = 32'(GuardIngestDrop);
    expected["GuardReportDrop0"]    = 32'(GuardReportDrop0);
    expected["GuardReportDrop1"]    = 32'(GuardReportDrop1);
    expected["CntIngestDisabled"]   = 32'(CntIngestDisabled);
    expected["CntIngestProtocol"]   = 32'(CntIngestProtocol);
    expected["CntWriteError"]       = 32'(CntWriteError);
    expected["CntDropOldest"]       = 32'(CntDropOldest);
    expected["CntStrayWriteResp"]   = 32'(CntStrayWriteResp);
    expected["CntStrayReadResp"]    = 32'(CntStrayReadResp);
    expected["CntReadError"]        = 32'(CntReadError);
    expected["CntPacketsIngested"]  = 32'(CntPacketsIngested);
    expected["CntPacketsGranted"]   = 32'(CntPacketsGranted);
    expected["CntEventsLost"]       = 32'(CntEventsLost);
    expected["CntEarlyReclaim"]     = 32'(CntEarlyReclaim);
    expected["CntReportsAccepted0"] = 32'(CntReportsAccepted0);
    expected["CntReportsAccepted1"] = 32'(CntReportsAccepted1);
    expected["CntSwFrames0"]        = 32'(CntSwFrames0);
    expected["CntSwFrames1"]        = 32'(CntSwFrames1);
    expected["CntSwDrops0"]         = 32'(CntSwDrops0);
    expected["CntSwDrops1"]         = 32'(CntSwDrops1);
    expected["CntReportFifoDrops"]  = 32'(CntReportFifoDrops);
    expected["CntAckRejected"]      = 32'(CntAckRejected);
    expected["CntRetxGranted"]      = 32'(CntRetxGranted);
    expected["CntUnrecoverable"]    = 32'(CntUnrecoverable);
    expected["CntProbes"]           = 32'(CntProbes);
    expected["CntParityFrames"]     = 32'(CntParityFrames);
    expected["CntGroupsPoisoned"]   = 32'(CntGroupsPoisoned);
    expected["CntCommitRefused"]    = 32'(CntCommitRefused);
    expected["CntRateDecrease"]     = 32'(CntRateDecrease);
    expected["CntReportsRejected0"] = 32'(CntReportsRejected0);
    expected["CntReportsRejected1"] = 32'(CntReportsRejected1);
    expected["RegEventThreshold"]   = 32'(RegEventThreshold);
    expected["EventThresholdReset"] = 32'd1;
    expected["EventThresholdMax"]   = 32'd64;
    expected["EventThresholdMask"]  = 32'h0000_007F;
    expected["NumIntCauses"]        = 32'(NumIntCauses);
    expected["IntEventLevel"]       = 32'(1) << IntEventLevel;
    expected["IntEventLost"]        = 32'(1) << IntEventLost;
    expected["IntDramError"]        = 32'(1) << IntDramError;
    expected["IntSwq0"]             = 32'(1) << IntSwq0;
    expected["IntSwq1"]             = 32'(1) << IntSwq1;
    expected["IntCommitRefused"]    = 32'(1) << IntCommitRefused;
    expected["IntIngestError"]      = 32'(1) << IntIngestError;
    expected["IntStrayResponse"]    = 32'(1) << IntStrayResponse;
    expected["IntLossCounted"]      = 32'(1) << IntLossCounted;
    expected["NumClockGates"]       = 32'(NumClockGates);
    expected["GateIngest"]          = 32'(1) << GateIngest;
    expected["GateBufmgr"]          = 32'(1) << GateBufmgr;
    expected["GateDramRd"]          = 32'(1) << GateDramRd;
    expected["GatePacer"]           = 32'(1) << GatePacer;
    expected["GatePathrate"]        = 32'(1) << GatePathrate;
    expected["GateFramer0"]         = 32'(1) << GateFramer0;
    expected["GateFramer1"]         = 32'(1) << GateFramer1;
    expected["GateReport0"]         = 32'(1) << GateReport0;
    expected["GateReport1"]         = 32'(1) << GateReport1;
    expected["GateReportFifo"]      = 32'(1) << GateReportFifo;
    expected["GateRetx"]            = 32'(1) << GateRetx;
    expected["GateTemplate"]        = 32'(1) << GateTemplate;
    expected["GateStats"]           = 32'(1) << GateStats;
    expected["ClockEnableMask"]     = 32'h0000_1FFF;
    expected["RegStatStreamBase"]   = 32'(RegStatStreamBase);
    expected["StatStreamBlockBytes"] = 32'(StatStreamBlockBytes);
    expected["RegStatPathBase"]     = 32'(RegStatPathBase);
    expected["StatPathBlockBytes"]  = 32'(StatPathBlockBytes);
    expected["RegStatPortBase"]     = 32'(RegStatPortBase);
    expected["StatPortBlockBytes"]  = 32'(StatPortBlockBytes);
    expected["NumStreamStats"]      = 32'(NumStreamStats);
    expected["NumPathStats"]        = 32'(NumPathStats);
    expected["NumPortStats"]        = 32'(NumPortStats);
    expected["StatPacketsIngested"] = 32'(StatPacketsIngested);
    expected["StatBytesIngested"]   = 32'(StatBytesIngested);
    expected["StatPacketsSent"]     = 32'(StatPacketsSent);
    expected["StatRetransmitted"]   = 32'(StatRetransmitted);
    expected["StatParityFrames"]    = 32'(StatParityFrames);
    expected["StatProbes"]          = 32'(StatProbes);
    expected["StatDrops"]           = 32'(StatDrops);
    expected["StatUnrecoverable"]   = 32'(StatUnrecoverable);
    expected["StatEarlyReclaims"]   = 32'(StatEarlyReclaims);
    expected["StatProtocolErrors"]  = 32'(StatProtocolErrors);
    expected["StatPathFrames"]      = 32'(StatPathFrames);
    expected["StatPathBytes"]       = 32'(StatPathBytes);
    expected["StatPathRateDecreases"] = 32'(StatPathRateDecreases);
    expected["StatPortFrames"]      = 32'(StatPortFrames);
    expected["StatPortBytes"]       = 32'(StatPortBytes);
    expected["StatPortAborts"]      = 32'(StatPortAborts);
    expected["StatStream5Drops"]    = 32'(RegStatStreamBase) + 5 * StatStreamBlockBytes +
        8 * 32'(StatDrops);
    expected["StatStream5DropsHigh"] = 32'(RegStatStreamBase) + 5 * StatStreamBlockBytes +
        8 * 32'(StatDrops) + 4;
    expected["StatPath3Bytes"]      = 32'(RegStatPathBase) + 3 * StatPathBlockBytes +
        8 * 32'(StatPathBytes);
    expected["StatPort1Aborts"]     = 32'(RegStatPortBase) + 1 * StatPortBlockBytes +
        8 * 32'(StatPortAborts);
    expected["StatPort1AbortsHigh"] = 32'(RegStatPortBase) + 1 * StatPortBlockBytes +
        8 * 32'(StatPortAborts) + 4;
    expected["Count27"]             = 32'(RegCountBase) + 4 * 27;
    expected["EvNone"]              = 32'(EvNone);
    expected["EvDropOldest"]        = 32'(EvDropOldest);
    expected["EvDropWrite"]         = 32'(EvDropWrite);
    expected["EvUnrecoverable"]     = 32'(EvUnrecoverable);
    expected["RegPathBase"]         = 32'(RegPathBase);
    expected["PathBlockBytes"]      = 32'(PathBlockBytes);
    expected["PathPort"]            = 32'(PathPort);
    expected["PathRate"]            = 32'(PathRate);
    expected["PathDepth"]           = 32'(PathDepth);
    expected["PathRetxFrac"]        = 32'(PathRetxFrac);
    expected["PathFloor"]           = 32'(PathFloor);
    expected["PathCeiling"]         = 32'(PathCeiling);
    expected["PathLossLimit"]       = 32'(PathLossLimit);
    expected["PathRttLimit"]        = 32'(PathRttLimit);
    expected["PathStep"]            = 32'(PathStep);
    expected["PathLawShift"]        = 32'(PathLawShift);
    expected["PathRateNow"]         = 32'(PathRateNow);
    expected["PathSrtt"]            = 32'(PathSrtt);
    expected["PathReg3Srtt"]        = 32'(RegPathBase) + 3 * PathBlockBytes + 32'(PathSrtt);
    expected["LossLimitMask"]       = spec_path_mask('h18);
    expected["ShiftFieldMask"]      = spec_path_mask('h24);
    expected["ShiftGainMax"]        = 32'd8;
    expected["ShiftWordN5G7"]       = 32'h0000_0705;
    expected["PathReg3Rate"]        = 32'(RegPathBase) + 3 * PathBlockBytes + 32'(PathRate);
    expected["RegStreamBase"]       = 32'(RegStreamBase);
    expected["StreamBlockBytes"]    = 32'(StreamBlockBytes);
    expected["StrCtrl"]             = 32'(StrCtrl);
    expected["StrSegment"]          = 32'(StrSegment);
    expected["StrRingBaseLo"]       = 32'(StrRingBaseLo);
    expected["StrRingBaseHi"]       = 32'(StrRingBaseHi);
    expected["StrRingSlots"]        = 32'(StrRingSlots);
    expected["StrRingStride"]       = 32'(StrRingStride);
    expected["StrRate"]             = 32'(StrRate);
    expected["StrRetention"]        = 32'(StrRetention);
    expected["StrMode"]             = 32'(StrMode);
    expected["StrModeParity"]       = 32'(StrModeParity);
    expected["StrModeActive"]       = 32'(StrModeActive);
    expected["StrParityActive"]     = 32'(StrParityActive);
    expected["StrStatus"]           = 32'(StrStatus);
    expected["StrNextSeq"]          = 32'(StrNextSeq);
    expected["StrSendSlot"]         = 32'(StrSendSlot);
    expected["StrTailSlot"]         = 32'(StrTailSlot);
    expected["StreamReg5Mode"]      = 32'(stream_reg(7'd5, StrMode));
    expected["RegTemplateBase"]     = 32'(RegTemplateBase);
    expected["TemplateBytes"]       = 32'(TemplateBytes);
    expected["TemplateWord2w7"]     = 32'(RegTemplateBase) + 2 * TemplateBytes + 4 * 7;
    expected["ModeFieldMask"]       = spec_stream_mask(8);
    expected["ParityFieldMask"]     = spec_stream_mask(9);
    expected["CtrlFieldMask"]       = spec_stream_mask(0);
    expected["RingBaseLoMask"]      = spec_stream_mask(2);
    expected["EventHiMask"]         = 32'h8007_007F;
    expected["RegSwqBase"]          = 32'(RegSwqBase);
    expected["SwqWindowBytes"]      = 32'(SwqWindowBytes);
    expected["SwqData1w9"]          = 32'(RegSwqBase) + SwqWindowBytes + 4 * 9;
    expected["SwqStatusMask"]       = 32'h00FF_BFFF;
    expected["IntMask"]             = 32'h0000_01FF;
    expected["ProbeIntervalReset"]  = 32'd1024;
    expected["ProbeIntervalMask"]   = 32'h00FF_FFFF;

    if (!$value$plusargs("HEADER=%s", path)) begin
      check(1'b0, "no +HEADER file given");
    end else begin
      file = $fopen(path, "r");
      check(file != 0, $sformatf("cannot open %s", path));
      seen = 0;
      while (file != 0 && $fscanf(
          file, "%s %h\n", name, value
      ) == 2) begin
        seen++;
        if (name == "ModeWord") begin
          apb_write(stream_addr(5, 8), value);
        end else if (name == "ParityWord") begin
          apb_write(stream_addr(5, 9), value);
        end else if (!expected.exists(name)) begin
          check(1'b0, $sformatf("header value %s has no package constant", name));
        end else begin
          check(value == expected[name], $sformatf(
                "header %s = %08h, jsn_pkg has %08h", name, value, expected[name]));
          expected.delete(name);
        end
      end
      if (file != 0) $fclose(file);
      check(seen > 0, "header value file is empty");
      check(expected.size() == 0, $sformatf("%0d header values missing", expected.size()));

      // The mode built from header fields decodes to the intended fields
      commit_delay_max = 0;
      apb_write(stream_addr(5, 0), 32'h2);
      if (commit_log.size() == 1) begin
        mode_commit_t mode;
        mode = commit_log[0];
        check(
            mode.stream == 7'd5 && mode.mode.ip_version == IpV6 && mode.mode.vlan &&
              mode.mode.two_path && mode.mode.overflow == OvfBackpressure &&
              mode.mode.template_index == 8'd9 && mode.mode.path_a == 5'd1 &&
              mode.mode.path_b == 5'd2 && mode.mode.k == 6'd12 && mode.mode.r == 3'd3 &&
              mode.mode.ctx_a == 5'd2 && mode.mode.ctx_b == 5'd3,
            $sformatf("mode from header fields decoded as %h", mode));
      end else begin
        check(1'b0, "no mode commit for the header mode");
      end
    end
    drain_cfg_check();
    finish_test("header");
  endtask

  // ========================================================================
  // Rate law, parity and two-path registers
  // ========================================================================

  task automatic test_path_registers();
    logic [31:0] value;
    do_reset();
    path_input_rate = 0;

    // Reset values, then all ones and random data in every word
    for (int path = 0; path < NumPaths; path++) begin
      for (int offset = 'h10; offset < 'h30; offset += 4) apb_check(path_addr(path, offset));
    end
    for (int path = 0; path < NumPaths; path++) begin
      for (int offset = 'h10; offset < 'h24; offset += 4) begin
        apb_write(path_addr(path, offset), 32'hFFFF_FFFF);
        apb_check(path_addr(path, offset));
        apb_write(path_addr(path, offset), $urandom);
        apb_check(path_addr(path, offset));
      end
    end

    // SHIFT: n any value, g at most 8, reserved bits ignored
    for (int gain = 0; gain < 16; gain++) begin
      logic [31:0] shift;
      shift = {20'hFFFFF, 4'(gain), 4'hF, 4'($urandom)};
      if (gain > 8) begin
        expect_error(1'b1, path_addr(NumPaths - 1, 'h24), shift, 4'hF, $sformatf("SHIFT g %0d", gain
                     ));
      end else begin
        expect_ok(path_addr(NumPaths - 1, 'h24), shift, $sformatf("SHIFT g %0d", gain));
      end
      apb_check(path_addr(NumPaths - 1, 'h24));
    end
    expect_error(1'b1, path_addr(0, 'h24), 32'h0000_0F00, 4'h3, "partial strobe on SHIFT");
    expect_error(1'b1, path_addr(0, 'h10), 32'h1, 4'h7, "partial strobe on FLOOR");

    // Read-only words refuse writes, whatever their value
    for (int path = 0; path < NumPaths; path++) begin
      expect_error(1'b1, path_addr(path, 'h28), 32'd0, 4'hF, "write to RATE_NOW");
      expect_error(1'b1, path_addr(path, 'h2C), 32'd0, 4'hF, "write to SRTT");
    end

    // Offsets from 0x30 are unmapped
    for (int offset = 'h30; offset < 'h80; offset += 4) begin
      expect_error(1'b0, path_addr(0, offset), 32'd0, 4'h0, $sformatf("read of offset %02h", offset
                   ));
      expect_error(1'b1, path_addr(NumPaths - 1, offset), 32'd0, 4'hF, $sformatf(
                   "write of offset %02h", offset));
    end

    // RATE_NOW and SRTT follow the path rate unit, RATE keeps its write
    path_input_rate = 50;
    for (int index = 0; index < 200; index++) begin
      int path;
      path = $urandom_range(NumPaths - 1);
      case ($urandom_range(
          3
      ))
        0:       apb_write(path_addr(path, 'h04), $urandom);
        1:       apb_check(path_addr(path, 'h28));
        2:       apb_check(path_addr(path, 'h2C));
        default: apb_check(path_addr(path, 'h04));
      endcase
    end
    apb_write(path_addr(1, 'h04), 32'h0123_4567);
    path_input_rate = 100;
    wait_cycles(4 * NumPaths);
    path_input_rate = 10;
    apb_read(path_addr(1, 'h04), value);
    check(value == 32'h0123_4567, "RATE does not read back the value written");
    drain_cfg_check();
    finish_test("path_registers");
  endtask

  task automatic test_commit_refused();
    do_reset();

    // A taken commit sets the active mode, a refused one leaves it
    apb_write(stream_addr(1, 8), random_mode());
    apb_write(stream_addr(1, 9), random_parity());
    commit_and_check(1, 32'h0000_0000, 2);
    for (int delay = 0; delay < 40; delay += 13) begin
      apb_write(stream_addr(1, 8), random_mode());
      apb_write(stream_addr(1, 9), random_parity());
      commit_refuse = 1'b1;
      commit_and_check(1, 32'h0000_7701, delay);
      commit_refuse = 1'b0;
    end

    // The enable of a refused write does not apply, so ring writes pass
    expect_ok(stream_addr(1, 4), 32'd5, "RING_SLOTS after a refused enabling commit");
    commit_and_check(1, 32'h0000_0001, 1);
    expect_error(1'b1, stream_addr(1, 4), 32'd6, 4'hF, "RING_SLOTS after a taken enabling commit");
    commit_refuse = 1'b1;
    commit_and_check(1, 32'h0000_0000, 0);
    commit_refuse = 1'b0;
    expect_error(1'b1, stream_addr(1, 4), 32'd6, 4'hF, "RING_SLOTS after a refused disable");

    // Refused on the first write to a stream
    commit_refuse = 1'b1;
    commit_and_check(2, 32'h0000_0001, 3);
    commit_refuse = 1'b0;

    // Random streams, modes, delays and answers
    for (int index = 0; index < 40; index++) begin
      int stream;
      stream = $urandom_range(NumStreams - 1);
      if ($urandom_range(1) != 0) apb_write(stream_addr(stream, 8), random_mode());
      if ($urandom_range(1) != 0) apb_write(stream_addr(stream, 9), random_parity());
      commit_refuse = 1'($urandom_range(1));
      commit_and_check(stream, {16'd0, 8'($urandom), 7'd0, 1'($urandom)}, $urandom_range(32));
      commit_refuse = 1'b0;
    end
    drain_cfg_check();
    finish_test("commit_refused");
  endtask

  task automatic pulse_counter(input int index, input int times);
    @(posedge clk);
    force_count       = 1'b1;
    force_count_index = index;
    repeat (times) @(posedge clk);
    force_count = 1'b0;
    wait_cycles(2);
  endtask

  // Counters 22 to 25 of the specification at 0x100 + 4n
  task automatic test_counter_indices();
    int          spec_index   [6] = '{22, 23, 24, 25, 26, 27};
    int          package_index[6];
    logic [31:0] value;
    do_reset();
    package_index = '{
        int'(CntParityFrames),
        int'(CntGroupsPoisoned),
        int'(CntCommitRefused),
        int'(CntRateDecrease),
        int'(CntReportsRejected0),
        int'(CntReportsRejected1)
    };
    check(NumGlobalCounts == GlobalCounts, $sformatf(
          "jsn_pkg has %0d global counters, the specification %0d", NumGlobalCounts, GlobalCounts));
    foreach (spec_index[i]) begin
      check(package_index[i] == spec_index[i], $sformatf(
            "jsn_pkg puts counter %0d at index %0d", spec_index[i], package_index[i]));
    end
    foreach (spec_index[i]) begin
      pulse_counter(package_index[i], i + 3);
      apb_read(20'h00100 + 20'(4 * spec_index[i]), value);
      check(value == 32'(i + 3), $sformatf(
            "COUNT[%0d] is %0d after %0d pulses", spec_index[i], value, i + 3));
      for (int index = 0; index < GlobalCounts; index++) apb_check(20'h00100 + 20'(4 * index));
    end
    for (int index = GlobalCounts; index < GlobalCounts + 4; index++) begin
      expect_error(1'b0, 20'h00100 + 20'(4 * index), 32'd0, 4'h0, $sformatf(
                   "read of COUNT[%0d]", index));
    end
    finish_test("counter_indices");
  endtask

  // ========================================================================
  // Clock enables, event threshold, interrupt causes and statistics
  // ========================================================================

  // The guard counters come from outside the unit and are read only. They
  // are not reset with the unit.
  task automatic test_guard_counters();
    for (int index = 0; index < NumGuardCounts; index++) guard_count[index] = $urandom;
    do_reset();
    for (int index = 0; index < NumGuardCounts; index++) apb_check(20'h00200 + 20'(4 * index));
    for (int round = 0; round < 40; round++) begin
      guard_count[$urandom_range(NumGuardCounts - 1)] = $urandom;
      apb_check(20'h00200 + 20'(4 * $urandom_range(NumGuardCounts - 1)));
    end
    for (int index = 0; index < NumGuardCounts; index++) begin
      expect_error(1'b1, 20'h00200 + 20'(4 * index), 32'd0, 4'hF, "guard counter write");
    end
    expect_error(1'b0, 20'h00200 + 20'(4 * NumGuardCounts), 32'd0, 4'h0,
                 "read past the guard counters");
    finish_test("guard_counters");
  endtask

  // An access phase in the engine reset completes with no wait state and
  // PSLVERR, and has no effect. The engine reset starts at a clock edge.
  task automatic test_access_in_reset();
    logic [19:0] addrs[4];
    int          waits;
    addrs = '{20'h00018, 20'h00000, 20'h00200, 20'h0000C};
    do_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    monitor_enable = 1'b0;
    foreach (addrs[index]) begin
      for (int write = 0; write < 2; write++) begin
        @(negedge clk);
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'(write);
        paddr   = addrs[index];
        pwdata  = 32'd102;
        pstrb   = 4'hF;
        @(negedge clk);
        penable = 1'b1;
        waits   = 0;
        while (!pready) begin
          @(negedge clk);
          waits++;
        end
        check(waits == 0, $sformatf("access to %05h in reset with %0d wait states",
                                    addrs[index], waits));
        check(pslverr, $sformatf("%s %05h in reset without pslverr", (write != 0) ? "write" : "read",
                                 addrs[index]));
        check(prdata == '0, $sformatf("read %05h in reset returned %08h", addrs[index],
                                      prdata));
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
    end
    check(!cfg_wr_valid, "configuration write from an access in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    monitor_enable = 1'b1;
    apb_check(20'h00018);
    apb_check(20'h0000C);
    drain_cfg_check();
    finish_test("access_in_reset");
  endtask

  // Setup phase in the last cycle of the engine reset, access phase in the
  // first cycle after it. The access is carried out with its wait states.
  task automatic test_first_cycle_access();
    int waits;
    for (int round = 0; round < 4; round++) begin
      do_reset();
      @(posedge clk);
      rst_n <= 1'b0;
      monitor_enable = 1'b0;
      wait_cycles(2 + round);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = (round % 2) == 0;
      paddr   = 20'h00018;
      pwdata  = 32'(101 + round);
      pstrb   = 4'hF;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      monitor_enable = 1'b1;
      penable        = 1'b1;
      waits          = 0;
      while (!pready) begin
        @(negedge clk);
        waits++;
        if (waits > AccessLimit) break;
      end
      check(waits >= 2, $sformatf("first-cycle access with %0d wait states", waits));
      check(!pslverr, "first-cycle access refused");
      if (!pwrite) begin
        check(prdata == 32'd64, $sformatf("first-cycle read of TICK_DIV %0d, expected 64",
                                         prdata));
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      apb_check(20'h00018);
      if (pwrite) begin
        check(m_global[20'h00018] == 32'(101 + round), "first-cycle write not in the model");
      end
    end
    drain_cfg_check();
    finish_test("first_cycle_access");
  endtask

  task automatic test_clock_enable();
    do_reset();
    check(clock_enable == '0, "clock_enable_o after reset");
    for (int gate = 0; gate < ClockGates; gate++) begin
      apb_write(20'h0000C, 32'(1) << gate);
      apb_check(20'h0000C);
      check(clock_enable == 13'(1 << gate), $sformatf("gate %0d alone", gate));
    end
    apb_write(20'h0000C, 32'hFFFF_FFFF);
    apb_check(20'h0000C);
    expect_error(1'b1, 20'h0000C, 32'h0, 4'h3, "partial strobe on CLOCK_ENABLE");
    check(clock_enable == '1, "clock_enable_o after a refused write");
    for (int index = 0; index < 40; index++) begin
      apb_write(20'h0000C, $urandom);
      apb_check(20'h0000C);
    end
    apb_write(20'h0000C, 32'h0);
    check(clock_enable == '0, "clock_enable_o after clearing");
    drain_cfg_check();
    finish_test("clock_enable");
  endtask

  // Cause 0 follows the queue level against EVENT_THRESHOLD
  task automatic test_event_threshold();
    logic [31:0] value;
    int          threshold;
    int          thresholds[5] = '{1, 2, 7, 63, 64};
    do_reset();
    apb_check(20'h0003C);
    apb_write(20'h00014, 32'h1);
    foreach (thresholds[i]) begin
      threshold = thresholds[i];
      apb_write(20'h0003C, 32'(threshold));
      while (m_events.size() < threshold - 1) begin
        inject_event_in_access_idle();
      end
      wait_cycles(3);
      apb_read(20'h00010, value);
      check(!value[0], $sformatf("cause 0 at level %0d, threshold %0d", m_events.size(),
                                 threshold));
      check(!irq, $sformatf("irq at level %0d, threshold %0d", m_events.size(), threshold));
      inject_event_in_access_idle();
      wait_cycles(3);
      apb_read(20'h00010, value);
      check(value[0], $sformatf("no cause 0 at level %0d, threshold %0d", m_events.size(),
                                threshold));
      check(irq, $sformatf("no irq at level %0d, threshold %0d", m_events.size(), threshold));
      apb_write(20'h00010, 32'h1);
      apb_read(20'h00010, value);
      check(value[0], "level cause 0 cleared by W1C");
      apb_check(20'h00034);
      wait_cycles(2);
      apb_read(20'h00010, value);
      check(!value[0], $sformatf("cause 0 after a pop below threshold %0d", threshold));
      while (m_events.size() != 0) apb_check(20'h00034);
    end

    // Lowering the threshold under the level raises the cause
    apb_write(20'h0003C, 32'd10);
    repeat (5) inject_event_in_access_idle();
    wait_cycles(2);
    apb_check(20'h00010);
    apb_write(20'h0003C, 32'd5);
    apb_check(20'h00010);
    apb_write(20'h0003C, 32'd6);
    apb_check(20'h00010);

    // Random thresholds with events and reads
    event_rate = 10;
    for (int index = 0; index < 200; index++) begin
      case ($urandom_range(
          3
      ))
        0:       apb_write(20'h0003C, 32'($urandom_range(66)));
        1:       apb_check(20'h00034);
        2:       apb_write(20'h00014, 32'($urandom_range(1)));
        default: apb_check(20'h00010);
      endcase
    end
    event_rate = 0;
    wait_cycles(3);
    while (m_events.size() != 0) apb_check(20'h00034);
    drain_cfg_check();
    finish_test("event_threshold");
  endtask

  // One drop event between accesses
  task automatic inject_event_in_access_idle();
    event_t single;
    single.kind   = EvDropWrite;
    single.stream = StreamW'($urandom_range(NumStreams - 1));
    single.number = $urandom;
    single.count  = EventCountW'($urandom_range(4095, 1));
    @(posedge clk);
    force_event      = 1'b1;
    force_event_data = single;
    @(posedge clk);
    force_event = 1'b0;
    @(negedge clk);
    @(negedge clk);
  endtask

  // Sticky causes 5 to 8: raised, masked, cleared, and a new cause in the
  // cycle of the clear
  task automatic sticky_cause(input int cause, input int source, input int counter = 0);
    logic [31:0] value;
    apb_write(20'h00014, 32'h0);
    apb_write(20'h00010, 32'h1FF);
    apb_read(20'h00010, value);
    check(!value[cause], $sformatf("cause %0d set before its event", cause));
    case (source)
      0: pulse_counter(counter, 1);
      1: inject_event_in_access_idle();
      default: begin
        unrec_rate = 100;
        @(negedge clk);
        @(negedge clk);
        unrec_rate = 0;
        wait_cycles(3);
      end
    endcase
    apb_read(20'h00010, value);
    check(value[cause], $sformatf("cause %0d not raised by source %0d", cause, source));
    check(!irq, $sformatf("irq for cause %0d without mask", cause));
    apb_write(20'h00014, 32'(StickyCauses) ^ (32'(1) << cause));
    wait_cycles(2);
    check(!irq, $sformatf("irq for cause %0d masked out", cause));
    apb_write(20'h00014, 32'(1) << cause);
    wait_cycles(2);
    check(irq, $sformatf("no irq for cause %0d", cause));
    apb_write(20'h00010, 32'h1FF ^ (32'(1) << cause));
    apb_read(20'h00010, value);
    check(value[cause], $sformatf("cause %0d cleared by a W1C of other bits", cause));
    apb_write(20'h00010, 32'(1) << cause);
    wait_cycles(2);
    check(!irq, $sformatf("irq after W1C of cause %0d", cause));
    apb_read(20'h00010, value);
    check(!value[cause], $sformatf("cause %0d after W1C", cause));
  endtask

  task automatic test_interrupt_causes();
    int          pulses [4] = '{int'(CntCommitRefused), int'(CntIngestProtocol),
                                int'(CntStrayWriteResp), int'(CntStrayReadResp)};
    logic [31:0] value;
    do_reset();
    apb_check(20'h00010);
    apb_check(20'h00014);

    // A counter pulse of each source sets its cause
    sticky_cause(5, 0, int'(CntCommitRefused));
    sticky_cause(6, 0, int'(CntIngestProtocol));
    foreach (pulses[i]) begin
      if (pulses[i] == int'(CntStrayWriteResp) || pulses[i] == int'(CntStrayReadResp)) begin
        apb_write(20'h00010, 32'h1FF);
        pulse_counter(pulses[i], 1);
        apb_read(20'h00010, value);
        check(value[7], $sformatf("stray response cause not raised by counter %0d", pulses[i]));
        apb_write(20'h00010, 32'h80);
        apb_read(20'h00010, value);
        check(!value[7], "stray response cause after W1C");
      end
    end
    sticky_cause(7, 0, int'(CntStrayWriteResp));
    apb_write(20'h00010, 32'h1FF);

    // Loss counted: a drop event, an unrecoverable event taken, and a drop
    // event lost to a full queue
    sticky_cause(8, 1);
    sticky_cause(8, 2);
    while (m_events.size() != 0) apb_check(20'h00034);
    apb_write(20'h00010, 32'h1FF);
    event_rate = 100;
    wait_cycles(EventDepth + 4);
    event_rate = 0;
    wait_cycles(2);
    apb_write(20'h00010, 32'h100);
    apb_read(20'h00010, value);
    check(!value[8], "loss cause after W1C");
    inject_event_in_access_idle();
    apb_read(20'h00010, value);
    check(value[8] && value[1], "lost drop event did not set causes 1 and 8");
    while (m_events.size() != 0) apb_check(20'h00034);

    // A counter pulse alone does not count as a loss
    apb_write(20'h00010, 32'h1FF);
    pulse_counter(int'(CntDropOldest), 2);
    pulse_counter(int'(CntUnrecoverable), 2);
    apb_read(20'h00010, value);
    check(!value[8], "loss cause from counter pulses alone");

    // Causes in the cycle of their clear stay set
    foreach (pulses[i]) begin
      fork
        apb_write(20'h00010, 32'h1FF);
        inject_count_in_access(pulses[i]);
      join
      apb_check(20'h00010);
    end

    // Random pulses, events and accesses with every mask
    event_rate = 5;
    count_rate = 3;
    unrec_rate = 5;
    for (int index = 0; index < 300; index++) begin
      case ($urandom_range(
          4
      ))
        0:       apb_write(20'h00014, 32'($urandom_range(511)));
        1:       apb_write(20'h00010, $urandom);
        2:       apb_check(20'h00034);
        3:       apb_write(20'h0003C, 32'($urandom_range(64, 1)));
        default: apb_check(20'h00010);
      endcase
    end
    event_rate = 0;
    count_rate = 0;
    unrec_rate = 0;
    wait_cycles(4);
    while (m_events.size() != 0) apb_check(20'h00034);
    drain_cfg_check();
    finish_test("interrupt_causes");
  endtask

  function automatic logic [19:0] stat_addr(input int region, input int index,
                                            input int counter);
    case (region)
      0:       return 20'h20000 + 20'(index) * 20'h80 + 20'(counter) * 20'd8;
      1:       return 20'h24000 + 20'(index) * 20'h20 + 20'(counter) * 20'd8;
      default: return 20'h24400 + 20'(index) * 20'h20 + 20'(counter) * 20'd8;
    endcase
  endfunction

  // Low word, request fields, then the latched high word
  task automatic stat_pair(input int region, input int index, input int counter);
    int requests;
    requests = stat_read_log.size();
    apb_check(stat_addr(region, index, counter));
    expect_waits(1 + StatDelay, "statistics low word");
    check(stat_read_log.size() == requests + 1, "low-word read without one statistics request");
    if (stat_read_log.size() == requests + 1) begin
      check(int'(stat_read_log[requests].region) == region &&
                int'(stat_read_log[requests].index) == index &&
                int'(stat_read_log[requests].counter) == counter, $sformatf(
            "request %p for region %0d index %0d counter %0d",
            stat_read_log[requests], region, index, counter));
    end
    apb_check(stat_addr(region, index, counter) + 20'd4);
    expect_waits(1, "statistics high word");
    check(stat_read_log.size() == requests + 1, "high-word read sent a statistics request");
  endtask

  task automatic test_statistics();
    int counts[3] = '{10, 3, 3};
    int blocks[3];
    do_reset();
    blocks = '{NumStreams, NumPaths, 2};
    m_stat_salt = {$urandom, $urandom};

    // High words read zero until the first low-word read
    apb_check(20'h20004);
    apb_check(20'h2404C);
    apb_check(20'h2443C);

    // Every counter of the first and last block of each region, and of
    // some blocks between
    for (int region = 0; region < 3; region++) begin
      for (int index = 0; index < blocks[region]; index++) begin
        if (index > 1 && index < blocks[region] - 1 && $urandom_range(3) != 0) continue;
        for (int counter = 0; counter < counts[region]; counter++) begin
          stat_pair(region, index, counter);
        end
      end
    end

    // A high-word read returns the last latched word, whichever counter
    apb_check(stat_addr(0, 1, 6));
    apb_check(stat_addr(1, 0, 2) + 20'd4);
    apb_check(stat_addr(2, 1, 0) + 20'd4);
    m_stat_salt = {$urandom, $urandom};
    apb_check(stat_addr(0, NumStreams - 1, 9) + 20'd4);
    apb_check(stat_addr(2, 0, 1));
    apb_check(stat_addr(0, 0, 0) + 20'd4);

    // Mixed with other traffic and changing values
    event_rate = 10;
    count_rate = 10;
    for (int index = 0; index < 200; index++) begin
      int region;
      region = $urandom_range(2);
      case ($urandom_range(
          4
      ))
        0: apb_check(stat_addr(region, $urandom_range(blocks[region] - 1),
                               $urandom_range(counts[region] - 1)));
        1: apb_check(stat_addr(region, $urandom_range(blocks[region] - 1),
                               $urandom_range(counts[region] - 1)) + 20'd4);
        2: m_stat_salt = {$urandom, $urandom};
        3: apb_check(20'h00034);
        default: apb_check(20'h10000 + 20'($urandom_range(NumPorts * 1024 - 1)) * 20'd4);
      endcase
    end
    event_rate = 0;
    count_rate = 0;
    wait_cycles(3);
    while (m_events.size() != 0) apb_check(20'h00034);

    // Reset clears the latched word
    do_reset();
    apb_check(20'h20004);
    drain_cfg_check();
    finish_test("statistics");
  endtask

  // ========================================================================
  // Sequence
  // ========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int stream = 0; stream < NumStreams; stream++) stream_stopped[stream] = 1'($urandom);
    cycle                = 0;
    errors               = 0;
    checks               = 0;
    tests_failed         = 0;
    abort_access         = 1'b0;
    event_rate           = 0;
    count_rate           = 0;
    force_event          = 1'b0;
    force_count          = 1'b0;
    commit_delay_max     = 4;
    status_delay_max     = 4;
    status_rsp_delay_max = 4;
    delay_fixed          = 1'b0;
    unrec_rate           = 0;
    unrec_serial         = 0;
    commit_refuse        = 1'b0;
    path_input_rate      = 10;
    m_stat_salt          = {$urandom, $urandom};
    for (int port = 0; port < NumPorts; port++) begin
      swq_status[port] = '0;
      m_swq_salt[port] = $urandom;
    end
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    guard_count = '0;
    for (int stream = 0; stream < NumStreams; stream++) m_status_table[stream] = '0;
    por_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(2);
    por_n = 1'b1;

    test_reset_values();
    test_access_types();
    test_pslverr();
    test_stream_readback();
    test_mode_commit();
    test_status_read();
    test_tod_latch();
    test_event_order();
    test_event_overflow();
    test_counters();
    test_interrupt();
    test_reset_mid_access();
    test_wait_states();
    test_swq_window();
    test_swq_pop();
    test_swq_interrupt();
    test_unrec_wait();
    test_unrec_and_drop();
    test_pready_bound();
    test_next_seq();
    test_header();
    test_path_registers();
    test_commit_refused();
    test_counter_indices();
    test_clock_enable();
    test_event_threshold();
    test_interrupt_causes();
    test_statistics();
    test_guard_counters();
    test_access_in_reset();
    test_first_cycle_access();

    $display("%s: %0d tests failed, %0d cycles", Prefix, tests_failed, cycle);
    $finish;
  end

endmodule
