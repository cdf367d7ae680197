// ==========================================================================
// tb_ram_sp.sv : single-port RAM against a shadow array
// ==========================================================================

module tb_ram_sp;

  localparam int Seed = 7;
  localparam int Operations = 12000;
  localparam int Watchdog = 200000;

  // Shapes cover flops, padded columns, one macro and three macro rows
  localparam int Configs = 5;
  localparam int Widths[Configs] = '{8, 72, 512, 64, 32};
  localparam int Depths[Configs] = '{16, 100, 128, 2048, 1536};

  logic               clk;
  int                 errors = 0;
  logic [Configs-1:0] done = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : g_config
    localparam int Width = Widths[config_index];
    localparam int Depth = Depths[config_index];
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

    logic                 en;
    logic                 we;
    logic [AddrWidth-1:0] addr;
    logic [    Width-1:0] wmask;
    logic [    Width-1:0] wdata;
    logic [    Width-1:0] rdata;

    jsn_ram_sp #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wmask(wmask),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] value;
      logic [     31:0] chunk;
      chunk = '0;
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index % 32 == 0) chunk = $urandom();
        value[bit_index] = chunk[bit_index%32];
      end
      return value;
    endfunction

    // Masks are mostly full or empty, with random bits in between
    function automatic logic [Width-1:0] random_mask();
      case ($urandom_range(
          3
      ))
        0:       return '1;
        1:       return '0;
        default: return random_word();
      endcase
    endfunction

    logic [Width-1:0] shadow    [Depth];
    logic [Width-1:0] expected;
    bit               read_seen;

    task automatic apply(input bit enable, input bit write, input int address,
                         input logic [Width-1:0] mask, input logic [Width-1:0] data);
      en    <= enable;
      we    <= write;
      addr  <= AddrWidth'(address);
      wmask <= mask;
      wdata <= data;
      @(posedge clk);
      if (enable && write) shadow[address] = (shadow[address] & ~mask) | (data & mask);
      if (enable && !write) begin
        expected  = shadow[address];
        read_seen = 1'b1;
      end
      @(negedge clk);
      if (read_seen && rdata !== expected) begin
        $display("ERROR %m: rdata %h, expected %h (address %0d)", rdata, expected, address);
        errors++;
      end
    endtask

    initial begin
      int address;
      en        = 1'b0;
      we        = 1'b0;
      addr      = '0;
      wmask     = '0;
      wdata     = '0;
      read_seen = 1'b0;
      void'($urandom(Seed + config_index));
`ifdef JSN_SRAM_MACROS
      if (Width * Depth > 4096) begin
        $display("tb_ram_sp: %0dx%0d on %0d rows and %0d columns of %0dx%0d macros", Depth, Width,
                 u_dut.Rows, u_dut.Columns, u_dut.MacroDepth, u_dut.MacroWidth);
      end
`endif
      @(negedge clk);

      // Fill every word
      for (address = 0; address < Depth; address++) begin
        apply(1'b1, 1'b1, address, '1, random_word());
      end

      // Random reads, masked writes and idle cycles
      for (int operation = 0; operation < Operations; operation++) begin
        address = $urandom_range(Depth - 1);
        case ($urandom_range(
            7
        ))
          0, 1:    apply(1'b0, 1'($urandom_range(1)), address, random_mask(), random_word());
          2, 3, 4: apply(1'b1, 1'b0, address, random_mask(), random_word());
          default: apply(1'b1, 1'b1, address, random_mask(), random_word());
        endcase
      end

      // Every word read back
      for (address = 0; address < Depth; address++) begin
        apply(1'b1, 1'b0, address, '0, '0);
      end

      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    if (errors != 0) $fatal(1, "TEST FAILED tb_ram_sp: %0d errors", errors);
    $display("TEST PASSED tb_ram_sp");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_ram_sp: watchdog after %0d cycles", Watchdog);
  end

endmodule
