/* ==========================================================================
 * header_dump.c : print jsn_regs.h values for the register testbench
 * ========================================================================== */

#include <stdio.h>

#include "jsn_regs.h"

#define DUMP(name, value) printf("%s %08x\n", name, (unsigned)(value))

int main(void) {
  /* Global registers */
  DUMP("RegId", JSN_REG_ID);
  DUMP("RegConfig", JSN_REG_CONFIG);
  DUMP("RegClockEnable", JSN_REG_CLOCK_ENABLE);
  DUMP("RegIntStatus", JSN_REG_INT_STATUS);
  DUMP("RegIntMask", JSN_REG_INT_MASK);
  DUMP("RegTickDiv", JSN_REG_TICK_DIV);
  DUMP("RegPacerLead", JSN_REG_PACER_LEAD);
  DUMP("RegTodLo", JSN_REG_TOD_LO);
  DUMP("RegTodHi", JSN_REG_TOD_HI);
  DUMP("RegEventLo", JSN_REG_EVENT_LO);
  DUMP("RegEventHi", JSN_REG_EVENT_HI);
  DUMP("RegEventStatus", JSN_REG_EVENT_STATUS);
  DUMP("RegEventThreshold", JSN_REG_EVENT_THRESHOLD);
  DUMP("RegReportPort", JSN_REG_REPORT_PORT);
  DUMP("RegGroupTimeout", JSN_REG_GROUP_TIMEOUT);
  DUMP("RegProbeInterval", JSN_REG_PROBE_INTERVAL);
  DUMP("RegSwqStatus0", JSN_REG_SWQ_STATUS0);
  DUMP("RegSwqPop0", JSN_REG_SWQ_POP0);
  DUMP("RegSwqStatus1", JSN_REG_SWQ_STATUS1);
  DUMP("RegSwqPop1", JSN_REG_SWQ_POP1);
  DUMP("RegCountBase", JSN_REG_COUNT_BASE);
  DUMP("JsnIdValue", JSN_ID_VALUE);

  /* Counters */
  DUMP("NumGlobalCounts", JSN_NUM_GLOBAL_COUNTS);
  DUMP("RegGuardCountBase", JSN_REG_GUARD_COUNT_BASE);
  DUMP("NumGuardCounts", JSN_NUM_GUARD_COUNTS);
  DUMP("GuardResets", JSN_GUARD_RESETS);
  DUMP("GuardAwHeld", JSN_GUARD_AW_HELD);
  DUMP("GuardArHeld", JSN_GUARD_AR_HELD);
  DUMP("GuardWHeld", JSN_GUARD_W_HELD);
  DUMP("GuardWZero", JSN_GUARD_W_ZERO);
  DUMP("GuardBDrained", JSN_GUARD_B_DRAINED);
  DUMP("GuardRDrained", JSN_GUARD_R_DRAINED);
  DUMP("GuardEgressHeld0", JSN_GUARD_EGRESS_HELD_0);
  DUMP("GuardEgressHeld1", JSN_GUARD_EGRESS_HELD_1);
  DUMP("GuardAbort0", JSN_GUARD_ABORT_0);
  DUMP("GuardAbort1", JSN_GUARD_ABORT_1);
  DUMP("GuardIngestDrop", JSN_GUARD_INGEST_DROP);
  DUMP("GuardReportDrop0", JSN_GUARD_REPORT_DROP_0);
  DUMP("GuardReportDrop1", JSN_GUARD_REPORT_DROP_1);
  DUMP("CntIngestDisabled", JSN_COUNT_INGEST_DISABLED);
  DUMP("CntIngestProtocol", JSN_COUNT_INGEST_PROTOCOL);
  DUMP("CntWriteError", JSN_COUNT_WRITE_ERROR);
  DUMP("CntDropOldest", JSN_COUNT_DROP_OLDEST);
  DUMP("CntStrayWriteResp", JSN_COUNT_STRAY_WRITE_RESP);
  DUMP("CntStrayReadResp", JSN_COUNT_STRAY_READ_RESP);
  DUMP("CntReadError", JSN_COUNT_READ_ERROR);
  DUMP("CntPacketsIngested", JSN_COUNT_PACKETS_INGESTED);
  DUMP("CntPacketsGranted", JSN_COUNT_PACKETS_GRANTED);
  DUMP("CntEventsLost", JSN_COUNT_EVENTS_LOST);
  DUMP("CntEarlyReclaim", JSN_COUNT_EARLY_RECLAIM);
  DUMP("CntReportsAccepted0", JSN_COUNT_REPORTS_ACCEPTED_0);
  DUMP("CntReportsAccepted1", JSN_COUNT_REPORTS_ACCEPTED_1);
  DUMP("CntSwFrames0", JSN_COUNT_SW_FRAMES_0);
  DUMP("CntSwFrames1", JSN_COUNT_SW_FRAMES_1);
  DUMP("CntSwDrops0", JSN_COUNT_SW_DROPS_0);
  DUMP("CntSwDrops1", JSN_COUNT_SW_DROPS_1);
  DUMP("CntReportFifoDrops", JSN_COUNT_REPORT_FIFO_DROPS);
  DUMP("CntAckRejected", JSN_COUNT_ACK_REJECTED);
  DUMP("CntRetxGranted", JSN_COUNT_RETX_GRANTED);
  DUMP("CntUnrecoverable", JSN_COUNT_UNRECOVERABLE);
  DUMP("CntProbes", JSN_COUNT_PROBES);
  DUMP("CntParityFrames", JSN_COUNT_PARITY_FRAMES);
  DUMP("CntGroupsPoisoned", JSN_COUNT_GROUPS_POISONED);
  DUMP("CntCommitRefused", JSN_COUNT_COMMIT_REFUSED);
  DUMP("CntRateDecrease", JSN_COUNT_RATE_DECREASE);
  DUMP("CntReportsRejected0", JSN_COUNT_REPORTS_REJECTED_0);
  DUMP("CntReportsRejected1", JSN_COUNT_REPORTS_REJECTED_1);
  DUMP("Count27", JSN_REG_COUNT(JSN_COUNT_REPORTS_REJECTED_1));

  /* Event threshold */
  DUMP("EventThresholdReset", JSN_EVENT_THRESHOLD_RESET);
  DUMP("EventThresholdMax", JSN_EVENT_THRESHOLD_MAX);
  DUMP("EventThresholdMask", JSN_EVENT_THRESHOLD_MASK);

  /* Interrupt causes */
  DUMP("NumIntCauses", JSN_NUM_INT_CAUSES);
  DUMP("IntEventLevel", JSN_INT_EVENT_LEVEL);
  DUMP("IntEventLost", JSN_INT_EVENT_LOST);
  DUMP("IntDramError", JSN_INT_DRAM_ERROR);
  DUMP("IntSwq0", JSN_INT_SWQ0_FRAME);
  DUMP("IntSwq1", JSN_INT_SWQ1_FRAME);
  DUMP("IntCommitRefused", JSN_INT_COMMIT_REFUSED);
  DUMP("IntIngestError", JSN_INT_INGEST_ERROR);
  DUMP("IntStrayResponse", JSN_INT_STRAY_RESPONSE);
  DUMP("IntLossCounted", JSN_INT_LOSS_COUNTED);

  /* Clock gates */
  DUMP("NumClockGates", JSN_NUM_CLOCK_GATES);
  DUMP("GateIngest", JSN_GATE_INGEST);
  DUMP("GateBufmgr", JSN_GATE_BUFMGR);
  DUMP("GateDramRd", JSN_GATE_DRAM_RD);
  DUMP("GatePacer", JSN_GATE_PACER);
  DUMP("GatePathrate", JSN_GATE_PATHRATE);
  DUMP("GateFramer0", JSN_GATE_FRAMER0);
  DUMP("GateFramer1", JSN_GATE_FRAMER1);
  DUMP("GateReport0", JSN_GATE_REPORT0);
  DUMP("GateReport1", JSN_GATE_REPORT1);
  DUMP("GateReportFifo", JSN_GATE_REPORT_FIFO);
  DUMP("GateRetx", JSN_GATE_RETX);
  DUMP("GateTemplate", JSN_GATE_TEMPLATE);
  DUMP("GateStats", JSN_GATE_STATS);
  DUMP("ClockEnableMask", JSN_CLOCK_ENABLE_MASK);

  /* Statistics counters */
  DUMP("RegStatStreamBase", JSN_REG_STAT_STREAM_BASE);
  DUMP("StatStreamBlockBytes", JSN_STAT_STREAM_BLOCK_BYTES);
  DUMP("RegStatPathBase", JSN_REG_STAT_PATH_BASE);
  DUMP("StatPathBlockBytes", JSN_STAT_PATH_BLOCK_BYTES);
  DUMP("RegStatPortBase", JSN_REG_STAT_PORT_BASE);
  DUMP("StatPortBlockBytes", JSN_STAT_PORT_BLOCK_BYTES);
  DUMP("NumStreamStats", JSN_NUM_STREAM_STATS);
  DUMP("NumPathStats", JSN_NUM_PATH_STATS);
  DUMP("NumPortStats", JSN_NUM_PORT_STATS);
  DUMP("StatPacketsIngested", JSN_STAT_PACKETS_INGESTED);
  DUMP("StatBytesIngested", JSN_STAT_BYTES_INGESTED);
  DUMP("StatPacketsSent", JSN_STAT_PACKETS_SENT);
  DUMP("StatRetransmitted", JSN_STAT_RETRANSMITTED);
  DUMP("StatParityFrames", JSN_STAT_PARITY_FRAMES);
  DUMP("StatProbes", JSN_STAT_PROBES);
  DUMP("StatDrops", JSN_STAT_DROPS);
  DUMP("StatUnrecoverable", JSN_STAT_UNRECOVERABLE);
  DUMP("StatEarlyReclaims", JSN_STAT_EARLY_RECLAIMS);
  DUMP("StatProtocolErrors", JSN_STAT_PROTOCOL_ERRORS);
  DUMP("StatPathFrames", JSN_STAT_PATH_FRAMES);
  DUMP("StatPathBytes", JSN_STAT_PATH_BYTES);
  DUMP("StatPathRateDecreases", JSN_STAT_PATH_RATE_DECREASES);
  DUMP("StatPortFrames", JSN_STAT_PORT_FRAMES);
  DUMP("StatPortBytes", JSN_STAT_PORT_BYTES);
  DUMP("StatPortAborts", JSN_STAT_PORT_ABORTS);
  DUMP("StatStream5Drops", JSN_REG_STAT_STREAM(5, JSN_STAT_DROPS));
  DUMP("StatStream5DropsHigh", JSN_REG_STAT_STREAM(5, JSN_STAT_DROPS) + JSN_STAT_HIGH);
  DUMP("StatPath3Bytes", JSN_REG_STAT_PATH(3, JSN_STAT_PATH_BYTES));
  DUMP("StatPort1Aborts", JSN_REG_STAT_PORT(1, JSN_STAT_PORT_ABORTS));
  DUMP("StatPort1AbortsHigh", JSN_REG_STAT_PORT(1, JSN_STAT_PORT_ABORTS) + JSN_STAT_HIGH);

  /* Event kinds */
  DUMP("EvNone", JSN_EVENT_NONE);
  DUMP("EvDropOldest", JSN_EVENT_DROP_OLDEST);
  DUMP("EvDropWrite", JSN_EVENT_DROP_WRITE);
  DUMP("EvUnrecoverable", JSN_EVENT_UNRECOVERABLE);

  /* Path block */
  DUMP("RegPathBase", JSN_REG_PATH_BASE);
  DUMP("PathBlockBytes", JSN_PATH_BLOCK_BYTES);
  DUMP("PathPort", JSN_PATH_PORT);
  DUMP("PathRate", JSN_PATH_RATE);
  DUMP("PathDepth", JSN_PATH_DEPTH);
  DUMP("PathRetxFrac", JSN_PATH_RETX_FRACTION);
  DUMP("PathFloor", JSN_PATH_FLOOR);
  DUMP("PathCeiling", JSN_PATH_CEILING);
  DUMP("PathLossLimit", JSN_PATH_LOSS_LIMIT);
  DUMP("PathRttLimit", JSN_PATH_RTT_LIMIT);
  DUMP("PathStep", JSN_PATH_STEP);
  DUMP("PathLawShift", JSN_PATH_SHIFT);
  DUMP("PathRateNow", JSN_PATH_RATE_NOW);
  DUMP("PathSrtt", JSN_PATH_SRTT);
  DUMP("PathReg3Rate", JSN_REG_PATH(3, JSN_PATH_RATE));
  DUMP("PathReg3Srtt", JSN_REG_PATH(3, JSN_PATH_SRTT));
  DUMP("LossLimitMask", JSN_PATH_LOSS_LIMIT_MASK);
  DUMP("ShiftFieldMask", JSN_SHIFT_N_MASK | JSN_SHIFT_G_MASK);
  DUMP("ShiftGainMax", JSN_SHIFT_G_MAX);
  DUMP("ShiftWordN5G7", (5u << JSN_SHIFT_N_SHIFT) | (7u << JSN_SHIFT_G_SHIFT));

  /* Stream block */
  DUMP("RegStreamBase", JSN_REG_STREAM_BASE);
  DUMP("StreamBlockBytes", JSN_STREAM_BLOCK_BYTES);
  DUMP("StrCtrl", JSN_STREAM_CTRL);
  DUMP("StrSegment", JSN_STREAM_SEGMENT);
  DUMP("StrRingBaseLo", JSN_STREAM_RING_BASE_LO);
  DUMP("StrRingBaseHi", JSN_STREAM_RING_BASE_HI);
  DUMP("StrRingSlots", JSN_STREAM_RING_SLOTS);
  DUMP("StrRingStride", JSN_STREAM_RING_STRIDE);
  DUMP("StrRate", JSN_STREAM_RATE);
  DUMP("StrRetention", JSN_STREAM_RETENTION);
  DUMP("StrMode", JSN_STREAM_MODE);
  DUMP("StrModeParity", JSN_STREAM_MODE_PARITY);
  DUMP("StrModeActive", JSN_STREAM_MODE_ACTIVE);
  DUMP("StrParityActive", JSN_STREAM_PARITY_ACTIVE);
  DUMP("StrStatus", JSN_STREAM_STATUS);
  DUMP("StrNextSeq", JSN_STREAM_NEXT_SEQ);
  DUMP("StrSendSlot", JSN_STREAM_SEND_SLOT);
  DUMP("StrTailSlot", JSN_STREAM_TAIL_SLOT);
  DUMP("StreamReg5Mode", JSN_REG_STREAM(5, JSN_STREAM_MODE));

  /* Template window */
  DUMP("RegTemplateBase", JSN_REG_TEMPLATE_BASE);
  DUMP("TemplateBytes", JSN_TEMPLATE_BYTES);
  DUMP("TemplateWord2w7", JSN_REG_TEMPLATE(2, 7));

  /* Software queue windows */
  DUMP("RegSwqBase", JSN_REG_SWQ_BASE);
  DUMP("SwqWindowBytes", JSN_SWQ_WINDOW_BYTES);
  DUMP("SwqData1w9", JSN_REG_SWQ_DATA(1, 9));
  DUMP("SwqStatusMask", JSN_SWQ_STATUS_LENGTH_MASK | JSN_SWQ_STATUS_ERROR |
                            JSN_SWQ_STATUS_FRAMES_MASK);
  DUMP("IntMask", JSN_INT_EVENT_LEVEL | JSN_INT_EVENT_LOST | JSN_INT_DRAM_ERROR |
                      JSN_INT_SWQ0_FRAME | JSN_INT_SWQ1_FRAME | JSN_INT_COMMIT_REFUSED |
                      JSN_INT_INGEST_ERROR | JSN_INT_STRAY_RESPONSE | JSN_INT_LOSS_COUNTED);
  DUMP("ProbeIntervalReset", JSN_PROBE_INTERVAL_RESET);
  DUMP("ProbeIntervalMask", JSN_PROBE_INTERVAL_MASK);

  /* A mode built from the header's fields: IPv6, 802.1Q, two paths,
     backpressure, template 9, path A 1, path B 2, k 12, r 3, contexts 2, 3 */
  DUMP("ModeWord", JSN_MODE_IPV6 | JSN_MODE_VLAN | JSN_MODE_TWO_PATH | JSN_MODE_BACKPRESSURE |
                       (9u << JSN_MODE_TEMPLATE_SHIFT) | (1u << JSN_MODE_PATH_A_SHIFT) |
                       (2u << JSN_MODE_PATH_B_SHIFT));
  DUMP("ParityWord", (12u << JSN_PARITY_K_SHIFT) | (3u << JSN_PARITY_R_SHIFT) |
                         (2u << JSN_PARITY_CTX_A_SHIFT) | (3u << JSN_PARITY_CTX_B_SHIFT));
  DUMP("ModeFieldMask", JSN_MODE_IPV6 | JSN_MODE_VLAN | JSN_MODE_TWO_PATH |
                            JSN_MODE_BACKPRESSURE | JSN_MODE_TEMPLATE_MASK |
                            JSN_MODE_PATH_A_MASK | JSN_MODE_PATH_B_MASK);
  DUMP("ParityFieldMask", JSN_PARITY_K_MASK | JSN_PARITY_R_MASK | JSN_PARITY_CTX_A_MASK |
                              JSN_PARITY_CTX_B_MASK);
  DUMP("CtrlFieldMask", JSN_CTRL_ENABLE | JSN_CTRL_SESSION_MASK);
  DUMP("RingBaseLoMask", JSN_RING_BASE_LO_MASK);
  DUMP("EventHiMask", JSN_EVENT_HI_VALID | JSN_EVENT_HI_KIND_MASK | JSN_EVENT_HI_STREAM_MASK);
  return 0;
}
