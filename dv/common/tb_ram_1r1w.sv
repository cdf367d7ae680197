// ==========================================================================
// tb_ram_1r1w.sv : two-port RAM against a shadow array
// ==========================================================================

module tb_ram_1r1w;

  localparam int Seed = 11;
  localparam int Operations = 12000;
  localparam int Watchdog = 200000;

  // Shapes cover flops, padded columns, wide tiling and a 3 x 3 macro grid
  localparam int Configs = 5;
  localparam int Widths[Configs] = '{8, 72, 512, 40, 32};
  localparam int Depths[Configs] = '{16, 100, 128, 1100, 64};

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

    logic                 wr_en;
    logic [AddrWidth-1:0] wr_addr;
    logic [    Width-1:0] wr_mask;
    logic [    Width-1:0] wr_data;
    logic                 rd_en;
    logic [AddrWidth-1:0] rd_addr;
    logic [    Width-1:0] rd_data;

    jsn_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_mask(wr_mask),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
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

    task automatic apply(input bit write, input int write_address, input logic [Width-1:0] mask,
                         input logic [Width-1:0] data, input bit read, input int read_address);
      if (write && read && read_address == write_address) begin
        $display("ERROR %m: same-address read and write of %0d", read_address);
        errors++;
      end
      wr_en   <= write;
      wr_addr <= AddrWidth'(write_address);
      wr_mask <= mask;
      wr_data <= data;
      rd_en   <= read;
      rd_addr <= AddrWidth'(read_address);
      @(posedge clk);
      if (read) begin
        expected  = shadow[read_address];
        read_seen = 1'b1;
      end
      if (write) shadow[write_address] = (shadow[write_address] & ~mask) | (data & mask);
      @(negedge clk);
      if (read_seen && rd_data !== expected) begin
        $display("ERROR %m: rd_data %h, expected %h (address %0d)", rd_data, expected,
                 read_address);
        errors++;
      end
    endtask

    initial begin
      int write_address;
      int read_address;
      bit write;
      bit read;
      wr_en     = 1'b0;
      wr_addr   = '0;
      wr_mask   = '0;
      wr_data   = '0;
      rd_en     = 1'b0;
      rd_addr   = '0;
      read_seen = 1'b0;
      void'($urandom(Seed + config_index));
`ifdef JSN_SRAM_MACROS
      if (Width * Depth > 4096) begin
        $display("tb_ram_1r1w: %0dx%0d on %0d rows and %0d columns of %0dx%0d macros", Depth,
                 Width, u_dut.Rows, u_dut.Columns, u_dut.MacroDepth, u_dut.MacroWidth);
      end
`endif
      @(negedge clk);

      // Fill every word
      for (write_address = 0; write_address < Depth; write_address++) begin
        apply(1'b1, write_address, '1, random_word(), 1'b0, 0);
      end

      // Random traffic on both ports
      for (int operation = 0; operation < Operations; operation++) begin
        write = ($urandom_range(1) == 1);
        read = ($urandom_range(1) == 1);
        write_address = $urandom_range(Depth - 1);
        read_address = ($urandom_range(7) == 0) ? (write_address + 1) % Depth :
            $urandom_range(Depth - 1);

        // A same-address read and write is a caller error (a_no_collision),
        // so the read moves to the next word
        if (read && write && read_address == write_address) begin
          read_address = (read_address + 1) % Depth;
        end
        apply(write, write_address, random_mask(), random_word(), read, read_address);
      end

      // Every word read back
      for (read_address = 0; read_address < Depth; read_address++) begin
        apply(1'b0, 0, '0, '0, 1'b1, read_address);
      end

      $display("tb_ram_1r1w: %0dx%0d checked", Depth, Width);
      done[config_index] = 1'b1;
    end
  end

  initial begin
    wait (done == '1);
    if (errors != 0) $fatal(1, "TEST FAILED tb_ram_1r1w: %0d errors", errors);
    $display("TEST PASSED tb_ram_1r1w");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED tb_ram_1r1w: watchdog after %0d cycles", Watchdog);
  end

endmodule
