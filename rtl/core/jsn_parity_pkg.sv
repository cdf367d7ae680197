// ==========================================================================
// jsn_parity_pkg.sv : parity encoder request and beat types
// ==========================================================================

package jsn_parity_pkg;
  import jsn_pkg::*;

  localparam int unsigned ParityRows = 4;
  localparam int unsigned ParityRowW = 2;
  localparam int unsigned ParityRowBeats = MaxPayload / (EgressDataW / 8);
  localparam int unsigned ParityBeatW = 8;
  localparam int unsigned ParityMetaBytes = 16;
  localparam int unsigned ParityMetaW = 8 * ParityMetaBytes;

  typedef enum logic {
    ParityMeta    = 1'b0,
    ParityPayload = 1'b1
  } parity_kind_e;

  // One metadata block or one payload beat of a first departure. The beat
  // offset counts 32-byte beats from the start of the payload.
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    parity_kind_e           kind;
    logic [GroupIndexW-1:0] index;
    logic [KW-1:0]          k;
    logic [RW-1:0]          r;
    logic [ParityBeatW-1:0] beat;
    logic                   last;
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
  } parity_acc_t;

  typedef struct packed {
    logic [CtxW-1:0]       ctx;
    logic [ParityRowW-1:0] row;
  } parity_rd_req_t;

endpackage
