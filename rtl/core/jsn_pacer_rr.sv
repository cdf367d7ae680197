// ==========================================================================
// jsn_pacer_rr.sv : round-robin pick over a request vector
// ==========================================================================

module jsn_pacer_rr #(
    parameter  int unsigned WIDTH      = 8,
    localparam int unsigned IndexWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     WIDTH-1:0] request_i,
    input  logic                  take_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned PadW = 1 << IndexWidth;

  typedef logic [IndexWidth-1:0][PadW-1:0] masks_t;

  // Bit b of mask i is set where bit i of the position b is set
  function automatic masks_t position_masks();
    masks_t masks;
    for (int unsigned index = 0; index < IndexWidth; index++) begin
      for (int unsigned position = 0; position < PadW; position++) begin
        masks[index][position] = position[index];
      end
    end
    return masks;
  endfunction

  localparam masks_t PositionMasks = position_masks();

  // One-hot to binary by one OR per index bit
  function automatic logic [IndexWidth-1:0] encode(input logic [PadW-1:0] one_hot);
    logic [IndexWidth-1:0] index;
    for (int unsigned bit_index = 0; bit_index < IndexWidth; bit_index++) begin
      index[bit_index] = |(one_hot & PositionMasks[bit_index]);
    end
    return index;
  endfunction

  // Lowest set bit, from a log-depth prefix OR of the bits below it
  function automatic logic [PadW-1:0] lowest(input logic [PadW-1:0] vector);
    logic [PadW-1:0] prefix;
    prefix = vector;
    for (int unsigned shift = 1; shift < PadW; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return vector & ~(prefix << 1);
  endfunction

  logic [IndexWidth-1:0] pointer;
  logic [      PadW-1:0] request;
  logic [      PadW-1:0] upper;
  logic [      PadW-1:0] chosen;

  // Requests at or above the pointer go first, then the lowest one
  assign request = PadW'(request_i);
  assign upper   = request & ~((PadW'(1) << pointer) - PadW'(1));
  assign chosen  = (|upper) ? lowest(upper) : lowest(request);

  assign valid_o = |request_i;
  assign index_o = encode(chosen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (take_i && valid_o) begin
      pointer <= (int'(index_o) == int'(WIDTH) - 1) ? '0 : index_o + 1'b1;
    end
  end

endmodule
