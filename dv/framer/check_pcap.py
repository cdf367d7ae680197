#!/usr/bin/env python3
# ==========================================================================
# check_pcap.py : scapy check of the framer testbench pcap files
# ==========================================================================

import argparse
import os
import sys

APP_HEADER_BYTES = 32
TYPE_DATA = 1
TYPE_PARITY = 2
META_BYTES = 16
FLAG_RETX = 0x1
FLAG_LAST = 0x2
FLAG_PROBE = 0x4


def check_frame(frame, index, scapy):
    """Return the faults scapy finds in one frame."""
    faults = []
    where = f"frame {index}"

    if scapy.Ether not in frame:
        return [f"{where}: not an Ethernet frame"]
    if frame[scapy.Ether].type == 0x8100 and scapy.Dot1Q not in frame:
        faults.append(f"{where}: 802.1Q tag not parsed")

    if scapy.IP in frame:
        ip = frame[scapy.IP]
        if ip.ihl != 5 or ip.proto != 17:
            faults.append(f"{where}: IPv4 ihl {ip.ihl} protocol {ip.proto}")
        if ip.len != len(bytes(ip)):
            faults.append(f"{where}: IPv4 total length {ip.len}, header and payload {len(bytes(ip))}")
        rebuilt = ip.copy()
        del rebuilt.chksum
        rebuilt = scapy.IP(bytes(rebuilt))
        if rebuilt.chksum != ip.chksum:
            faults.append(f"{where}: IPv4 checksum {ip.chksum:#06x}, scapy computes {rebuilt.chksum:#06x}")
        if scapy.checksum(bytes(ip)[:20]) != 0:
            faults.append(f"{where}: IPv4 header does not sum to zero")
    elif scapy.IPv6 in frame:
        ip = frame[scapy.IPv6]
        if ip.nh != 17:
            faults.append(f"{where}: IPv6 next header {ip.nh}")
        if ip.plen != len(bytes(ip.payload)):
            faults.append(f"{where}: IPv6 payload length {ip.plen}, payload {len(bytes(ip.payload))}")
    else:
        return faults + [f"{where}: neither IPv4 nor IPv6"]

    if scapy.UDP not in frame:
        return faults + [f"{where}: no UDP header"]
    udp = frame[scapy.UDP]
    segment = bytes(udp)
    if udp.len != len(segment):
        faults.append(f"{where}: UDP length {udp.len}, segment {len(segment)}")

    # scapy fills the checksum again from the pseudo-header and sends a
    # computed zero as 0xFFFF, which is the rule the framer follows
    rebuilt = frame.copy()
    del rebuilt[scapy.UDP].chksum
    rebuilt = scapy.Ether(bytes(rebuilt))
    if rebuilt[scapy.UDP].chksum != udp.chksum:
        faults.append(f"{where}: UDP checksum {udp.chksum:#06x}, scapy computes "
                      f"{rebuilt[scapy.UDP].chksum:#06x}")
    if udp.chksum == 0:
        faults.append(f"{where}: UDP checksum sent as zero")
    if scapy.IP in frame:
        verify = scapy.in4_chksum(17, frame[scapy.IP], segment)
    else:
        verify = scapy.in6_chksum(17, frame[scapy.IPv6], segment)
    if verify != 0:
        faults.append(f"{where}: UDP segment does not sum to zero with its pseudo-header")

    app = segment[8:]
    if len(app) < APP_HEADER_BYTES:
        return faults + [f"{where}: UDP payload of {len(app)} bytes"]
    kind = app[0] >> 4
    if kind not in (TYPE_DATA, TYPE_PARITY):
        faults.append(f"{where}: application header type {kind}")
    flags = app[0] & 0xF
    retx = bool(flags & FLAG_RETX)
    probe = bool(flags & FLAG_PROBE)
    if flags & 0x8:
        faults.append(f"{where}: reserved flag bit 3 set")
    if retx and probe:
        faults.append(f"{where}: flags mark both a retransmission and a probe")
    ids = int.from_bytes(app[2:4], "big")
    group = int.from_bytes(app[12:14], "big")
    word14 = int.from_bytes(app[14:18], "big")
    payload_length = word14 & 0x3FFF
    group_fields = ((ids >> 1) & 0x7, group, word14 >> 26, (word14 >> 20) & 0x3F,
                    (word14 >> 14) & 0x3F, flags & FLAG_LAST)
    if ids & 1:
        faults.append(f"{where}: bit 0 of the stream word is set")
    if payload_length != len(app) - APP_HEADER_BYTES:
        faults.append(f"{where}: payload length field {payload_length}, payload "
                      f"{len(app) - APP_HEADER_BYTES}")
    if kind == TYPE_PARITY:
        index, k, sent = word14 >> 26, (word14 >> 20) & 0x3F, (word14 >> 14) & 0x3F
        r = (ids >> 1) & 0x7
        if flags & (FLAG_RETX | FLAG_PROBE):
            faults.append(f"{where}: parity frame with flags {flags:#x}")
        if group == 0 or r == 0 or k == 0 or not k <= index < k + r:
            faults.append(f"{where}: parity frame with group {group}, index {index}, k {k}, r {r}")
        if not 1 <= sent <= k:
            faults.append(f"{where}: parity frame with {sent} members sent of k {k}")
        if bool(flags & FLAG_LAST) != (index == k + r - 1):
            faults.append(f"{where}: last-of-group flag {flags & FLAG_LAST} on index {index}")
        if any(app[20:28]):
            faults.append(f"{where}: parity frame with a sample time")
        if payload_length < META_BYTES:
            faults.append(f"{where}: parity payload of {payload_length} bytes")
    elif (word14 >> 14) & 0x3F:
        faults.append(f"{where}: parity count field set in a frame of type 1")
    if (retx or probe) and any(group_fields):
        faults.append(f"{where}: group fields {group_fields} in a retransmission or probe")
    if probe:
        if len(app) != APP_HEADER_BYTES or udp.len != 8 + APP_HEADER_BYTES:
            faults.append(f"{where}: probe with UDP length {udp.len}")
        if any(app[20:28]):
            faults.append(f"{where}: probe with a sample time")
    return faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", default="framer-scapy")
    parser.add_argument("directory")
    args = parser.parse_args()

    try:
        import scapy.all
        from scapy.layers.inet import in4_chksum
        from scapy.layers.inet6 import in6_chksum
        from scapy.utils import checksum
    except ImportError as error:
        print(f"NOTRUN {args.label}: scapy is not installed ({error})")
        return 0

    class Scapy:
        Ether = scapy.all.Ether
        Dot1Q = scapy.all.Dot1Q
        IP = scapy.all.IP
        IPv6 = scapy.all.IPv6
        UDP = scapy.all.UDP

    Scapy.in4_chksum = staticmethod(in4_chksum)
    Scapy.in6_chksum = staticmethod(in6_chksum)
    Scapy.checksum = staticmethod(checksum)

    summary = os.path.join(args.directory, "framer_pcap.txt")
    if not os.path.exists(summary):
        print(f"FAIL {args.label}: {summary} is missing")
        return 1

    faults = []
    frames = 0
    with open(summary) as lines:
        entries = [line.split() for line in lines if line.strip()]
    if not entries:
        print(f"FAIL {args.label}: {summary} is empty, the testbench did not finish")
        return 1
    for entry in entries:
        if len(entry) != 2 or not entry[1].isdigit():
            faults.append(f"{summary}: unparsed line {' '.join(entry)}")
            continue
        name, expected = entry
        packets = scapy.all.rdpcap(os.path.join(args.directory, name))
        if len(packets) != int(expected):
            faults.append(f"{name}: {len(packets)} frames, testbench wrote {expected}")
        if len(packets) == 0:
            faults.append(f"{name}: no frames")
        for index, frame in enumerate(packets):
            faults += [f"{name} {fault}" for fault in check_frame(frame, index, Scapy)]
        frames += len(packets)

    if faults:
        for fault in faults[:20]:
            print(f"  {fault}")
        print(f"FAIL {args.label}: {len(faults)} faults in {frames} frames")
        return 1
    print(f"PASS {args.label}: {frames} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
