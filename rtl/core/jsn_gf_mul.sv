// ==========================================================================
// jsn_gf_mul.sv : GF(2^8) multiplier, Karatsuba with 0x11d reduction
// ==========================================================================

// Two-step multiplier of "Research Problem: Fully Parallel Multipliers for
// GF(2^m)", section "2^k n-bit Karatsuba Multipliers": one Karatsuba split
// into 4-bit halves with classical 4x4 products, then reduction.
module jsn_gf_mul (
    input  logic [7:0] a_i,
    input  logic [7:0] b_i,
    output logic [7:0] product_o
);

  // ========================================================================
  // Classical 4x4 polynomial product
  // ========================================================================

  function automatic logic [6:0] mul4(input logic [3:0] a, input logic [3:0] b);
    logic [6:0] c;
    c[0] = a[0] & b[0];
    c[1] = (a[1] & b[0]) ^ (a[0] & b[1]);
    c[2] = (a[2] & b[0]) ^ (a[1] & b[1]) ^ (a[0] & b[2]);
    c[3] = (a[3] & b[0]) ^ (a[2] & b[1]) ^ (a[1] & b[2]) ^ (a[0] & b[3]);
    c[4] = (a[3] & b[1]) ^ (a[2] & b[2]) ^ (a[1] & b[3]);
    c[5] = (a[3] & b[2]) ^ (a[2] & b[3]);
    c[6] = a[3] & b[3];
    return c;
  endfunction

  // ========================================================================
  // Karatsuba step
  // ========================================================================

  logic [ 3:0] a_sum;
  logic [ 3:0] b_sum;
  logic [ 6:0] low;
  logic [ 6:0] high;
  logic [ 6:0] middle;
  logic [ 6:0] mixed;
  logic [14:0] full;

  assign a_sum        = a_i[3:0] ^ a_i[7:4];
  assign b_sum        = b_i[3:0] ^ b_i[7:4];

  assign low          = mul4(a_i[3:0], b_i[3:0]);
  assign high         = mul4(a_i[7:4], b_i[7:4]);
  assign middle       = mul4(a_sum, b_sum);

  assign mixed        = middle ^ low ^ high;

  // low + x^4 mixed + x^8 high
  assign full[3:0]    = low[3:0];
  assign full[6:4]    = low[6:4] ^ mixed[2:0];
  assign full[7]      = mixed[3];
  assign full[10:8]   = high[2:0] ^ mixed[6:4];
  assign full[14:11]  = high[6:3];

  // ========================================================================
  // Reduction modulo x^8 + x^4 + x^3 + x^2 + 1
  // ========================================================================

  // Column i lists the degrees 8 to 14 whose residue has bit i set
  assign product_o[0] = full[0] ^ full[8] ^ full[12] ^ full[13] ^ full[14];
  assign product_o[1] = full[1] ^ full[9] ^ full[13] ^ full[14];
  assign product_o[2] = full[2] ^ full[8] ^ full[10] ^ full[12] ^ full[13];
  assign product_o[3] = full[3] ^ full[8] ^ full[9] ^ full[11] ^ full[12];
  assign product_o[4] = full[4] ^ full[8] ^ full[9] ^ full[10] ^ full[14];
  assign product_o[5] = full[5] ^ full[9] ^ full[10] ^ full[11];
  assign product_o[6] = full[6] ^ full[10] ^ full[11] ^ full[12];
  assign product_o[7] = full[7] ^ full[11] ^ full[12] ^ full[13];

endmodule
