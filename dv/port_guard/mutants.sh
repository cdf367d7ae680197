#!/usr/bin/env bash
# ==========================================================================
# mutants.sh : deliberate test bugs in copies of the port guard
# ==========================================================================
# Usage: mutants.sh BUILD_DIR [SEED]
# Each row changes one line of a copy of rtl/core/jsn_port_guard.sv. The
# copy is built without the guard's own assertions (SYNTHESIS defined), so
# a kill comes from the testbench checks or its cycle watchdog. Lint
# warnings of a mutated copy do not stop its build. A build error is
# reported as such and is not a kill.

set -u
build="$1/port_guard/mutants"
seed="${2:-1}"
mkdir -p "$build"

# name@original text@mutated text
mutants=(
  "no_drain@end else if (drained) begin@end else begin"
  "wlast_always@m_w_o.last = w_last;@m_w_o.last = 1'b1;"
  "no_bready@assign m_b_ready_o = in_reset ? (write_count_q != '0) : e_b_ready_i;@assign m_b_ready_o = in_reset ? 1'b0 : e_b_ready_i;"
  "abort_no_tuser@m_tuser_o[port]  = 1'b1;@m_tuser_o[port]  = 1'b0;"
  "no_late_drop@in_drop_q <= in_drop & ~(in_take & in_last);@in_drop_q <= '0;"
  "no_aw_hold@assign m_aw_valid_o = in_reset ? aw_pending_q : e_aw_valid_i;@assign m_aw_valid_o = in_reset ? 1'b0 : e_aw_valid_i;"
  "reads_ignored@(write_count_q == '0) && (read_busy_q == '0)@(write_count_q == '0)"
  "no_pending_egress@assign egress_owed = egress_open_q | egress_stall_q;@assign egress_owed = egress_open_q;"
  "no_commit_bypass@assign head_len = (open_count_q == '0) ? BeatW'(e_aw_i.len) : burst_len_q[burst_head_q];@assign head_len = burst_len_q[burst_head_q];"
  "strobes_kept@m_w_o      = '0;@m_w_o      = e_w_i;"
  "ingress_leak@assign in_engine_valid   = in_valid & ~in_drop & ~in_reset_all;@assign in_engine_valid   = in_valid & ~in_reset_all;"
  "commit_on_take@assign aw_commit    = !in_reset && e_aw_valid_i && !aw_pending_q;@assign aw_commit    = !in_reset && e_aw_valid_i && m_aw_ready_i;"
  "w_hold_lost@end else if (w_stall_q) begin@end else if (1'b0) begin"
  "egress_hold_lost@end else if (egress_stall_q[port]) begin@end else if (1'b0) begin"
  "w_hold_one_cycle@w_stall_q    <= (in_reset ? w_stall_q : e_w_valid_i) && !m_w_ready_i;@w_stall_q    <= !in_reset && e_w_valid_i && !m_w_ready_i;"
  "resets_every_cycle@count_event[GuardResets]     = engine_seen_q && in_reset;@count_event[GuardResets]     = in_reset;"
  "late_drop_uncounted@count_event[GuardIngestDrop] = in_take[0] && in_drop[0];@count_event[GuardIngestDrop] = in_take[0] && in_drop[0] && in_reset;"
  "held_as_zero@count_event[GuardWZero]      = in_reset && !w_stall_q && w_take;@count_event[GuardWZero]      = in_reset && w_take;"
)

printf '%-20s %s\n' "Mutant" "Result"
for row in "${mutants[@]}"; do
  IFS='@' read -r name from to <<< "$row"
  dir="$build/$name"
  mkdir -p "$dir"
  if ! python3 - "$from" "$to" "$dir/jsn_port_guard.sv" <<'PY'
import sys
text = open("rtl/core/jsn_port_guard.sv").read()
old, new, out = sys.argv[1:4]
if text.count(old) != 1:
    sys.exit(1)
open(out, "w").write(text.replace(old, new))
PY
  then
    printf '%-20s %s\n' "$name" "NOT APPLIED (original text not found once)"
    continue
  fi
  if ! verilator --binary --timing -Wall -Wno-fatal --assert -j 2 --timescale 1ns/1ps -DSYNTHESIS \
      --top-module tb_port_guard -Mdir "$dir/obj" rtl/lint.vlt dv/port_guard/port_guard.vlt \
      rtl/core/jsn_pkg.sv -f rtl/common/common.f "$dir/jsn_port_guard.sv" \
      dv/port_guard/tb_port_guard.sv > "$dir/build.log" 2>&1; then
    printf '%-20s %s\n' "$name" "BUILD ERROR (no kill)"
    continue
  fi
  "$dir/obj/Vtb_port_guard" +seed="$seed" > "$dir/run.log" 2>&1
  failed=$(grep -c '^FAIL ' "$dir/run.log")
  if [[ $failed -gt 0 ]]; then
    printf '%-20s %s\n' "$name" "killed, $failed of 12 tests fail"
  else
    printf '%-20s %s\n' "$name" "LIVE"
  fi
done
