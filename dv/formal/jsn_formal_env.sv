// ==========================================================================
// jsn_formal_env.sv : formal configuration and proof environment
// ==========================================================================

package jsn_formal_pkg;
  import jsn_pkg::*;

  // Sizes of the proofs, the product defaults elsewhere
  localparam jsn_cfg_t JsnCfgFormal = '{
    num_streams:       4,
    num_paths:         4,
    num_ports:         2,
    num_read_ids:      4,
    num_parity_ctx:    4,
    window_packets:    1024,
    egress_buf_beats:  16,
    retx_area_beats:   16,
    num_checkpoints:   5,
    num_reads_tracked: 4,
    wheel_slots:       256,
    num_templates:     256,
    stage_beats:       128,
    event_depth:       4,
    report_fifo_depth: 4,
    swq_bytes:         4096,
    retx_slots:        12
  };

  // Read engine proof: two read IDs and eight-beat buffers
  localparam jsn_cfg_t JsnCfgFormalRead = '{
    num_streams:       4,
    num_paths:         4,
    num_ports:         2,
    num_read_ids:      2,
    num_parity_ctx:    4,
    window_packets:    1024,
    egress_buf_beats:  8,
    retx_area_beats:   8,
    num_checkpoints:   5,
    num_reads_tracked: 4,
    wheel_slots:       256,
    num_templates:     256,
    stage_beats:       128,
    event_depth:       4,
    report_fifo_depth: 4,
    swq_bytes:         4096,
    retx_slots:        12
  };
endpackage

// ==========================================================================
// Reset
// ==========================================================================

module jsn_formal_reset (
    input  logic clk,
    output logic rst_n,
    output logic init
);
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign init  = init_q;
  assign rst_n = !init_q;
endmodule

// ==========================================================================
// Reset and free values
// ==========================================================================

// Bound property modules read the free values by the upward name u_free,
// because read_slang drops the anyconst and anyseq attributes.
module jsn_formal_free (
    input  logic        clk,
    input  logic        init,
    input  logic [15:0] seq_i,
    input  logic [31:0] const_i,
    output logic [15:0] any_seq,
    output logic [31:0] any_const
);
  logic [31:0] const_q;

  always_ff @(posedge clk) const_q <= const_i;
  always_comb if (!init) assume (const_i == const_q);

  assign any_seq   = seq_i;
  assign any_const = const_i;
endmodule

// ==========================================================================
// Valid held until ready
// ==========================================================================

module jsn_formal_hold #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             init,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);
  logic             waiting_q;
  logic [WIDTH-1:0] data_q;

  always_ff @(posedge clk) begin
    waiting_q <= !init && valid && !ready;
    data_q    <= data;
  end

  always_comb begin
    if (!init && waiting_q) assume (valid && (data == data_q));
  end
endmodule
