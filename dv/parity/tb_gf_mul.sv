// ==========================================================================
// tb_gf_mul.sv : dumps every product of the GF(2^8) multiplier
// ==========================================================================

module tb_gf_mul;

  logic [7:0] a;
  logic [7:0] b;
  logic [7:0] product;

  jsn_gf_mul u_dut (
      .a_i      (a),
      .b_i      (b),
      .product_o(product)
  );

  initial begin
    string path;
    int    fd;
    if (!$value$plusargs("DUMP=%s", path)) path = "gf_mul.txt";
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("FAIL tb_gf_mul: cannot open %s", path);
      $finish;
    end
    for (int x = 0; x < 256; x++) begin
      for (int y = 0; y < 256; y++) begin
        a = 8'(x);
        b = 8'(y);
        #1;
        $fdisplay(fd, "%02x %02x %02x", a, b, product);
      end
    end
    $fclose(fd);
    $display("tb_gf_mul: 65536 products in %s", path);
    $finish;
  end

endmodule
