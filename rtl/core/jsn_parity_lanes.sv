// ==========================================================================
// jsn_parity_lanes.sv : byte-lane multipliers for the parity rows
// ==========================================================================

module jsn_parity_lanes #(
    parameter  int LANES = 32,
    parameter  int ROWS  = 4,
    localparam int Width = 8 * LANES
) (
    input  logic [ ROWS-1:0][      7:0] coeff_i,
    input  logic [Width-1:0]            data_i,
    output logic [ ROWS-1:0][Width-1:0] product_o
);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      jsn_gf_mul u_mul (
          .a_i      (data_i[8*lane+:8]),
          .b_i      (coeff_i[row]),
          .product_o(product_o[row][8*lane+:8])
      );
    end
  end

endmodule
