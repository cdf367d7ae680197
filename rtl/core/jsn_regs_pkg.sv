// ==========================================================================
// jsn_regs_pkg.sv : register unit access kinds and stream words
// ==========================================================================

package jsn_regs_pkg;

  import jsn_pkg::*;

  // ------------------------------------------------------------------------
  // Access kinds
  // ------------------------------------------------------------------------

  typedef enum logic [2:0] {
    KindUnmapped,
    KindGlobal,
    KindStream,
    KindTemplate,
    KindSwq,
    KindStat
  } kind_e;

  // ------------------------------------------------------------------------
  // Stream register words
  // ------------------------------------------------------------------------

  localparam int unsigned WordW = 4;

  localparam logic [WordW-1:0] WordCtrl = StrCtrl[5:2];
  localparam logic [WordW-1:0] WordSegment = StrSegment[5:2];
  localparam logic [WordW-1:0] WordRingBaseLo = StrRingBaseLo[5:2];
  localparam logic [WordW-1:0] WordRingBaseHi = StrRingBaseHi[5:2];
  localparam logic [WordW-1:0] WordRingSlots = StrRingSlots[5:2];
  localparam logic [WordW-1:0] WordRingStride = StrRingStride[5:2];
  localparam logic [WordW-1:0] WordRate = StrRate[5:2];
  localparam logic [WordW-1:0] WordRetention = StrRetention[5:2];
  localparam logic [WordW-1:0] WordMode = StrMode[5:2];
  localparam logic [WordW-1:0] WordModeParity = StrModeParity[5:2];
  localparam logic [WordW-1:0] WordModeActive = StrModeActive[5:2];
  localparam logic [WordW-1:0] WordParityActive = StrParityActive[5:2];
  localparam logic [WordW-1:0] WordStatus = StrStatus[5:2];
  localparam logic [WordW-1:0] WordNextSeq = StrNextSeq[5:2];
  localparam logic [WordW-1:0] WordSendSlot = StrSendSlot[5:2];

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlCommitBit = 1;

  // Writable fields of each stored word, so reserved bits read as zero
  function automatic logic [ApbDataW-1:0] stream_field_mask(input logic [WordW-1:0] word);
    unique case (word)
      WordCtrl:                         return 32'h0000_FF01;
      WordSegment:                      return 32'h0000_00FF;
      WordRingBaseLo:                   return 32'hFFFF_FFC0;
      WordRingBaseHi:                   return 32'h0000_00FF;
      WordRingSlots:                    return 32'h0000_001F;
      WordRingStride:                   return 32'h0000_0FFF;
      WordRate:                         return 32'hFFFF_FFFF;
      WordRetention:                    return 32'h00FF_FFFF;
      WordMode, WordModeActive:         return 32'h1F1F_FF0F;
      WordModeParity, WordParityActive: return 32'h1F1F_073F;
      default:                          return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] stream_reset_value(input logic [WordW-1:0] word);
    unique case (word)
      WordSegment:    return 32'd128;
      WordRingStride: return 32'd129;
      default:        return 32'd0;
    endcase
  endfunction

endpackage
