#!/usr/bin/env python3
# ==========================================================================
# check_pcap.py : scapy check of every egress pcap frame
# ==========================================================================

import glob
import os
import sys
import zlib

APP_HEADER_BYTES = 32
TYPE_DATA = 1
TYPE_PARITY = 2
FLAG_RETX = 1
FLAG_PROBE = 4
MAX_REPORTS = 20


def fail_now(reason):
    print(f"FAIL pcap_check: {reason}")
    sys.exit(1)


try:
    from scapy.layers.inet import IP, UDP, in4_chksum
    from scapy.layers.inet6 import IPv6, in6_chksum
    from scapy.layers.l2 import Dot1Q, Ether
    from scapy.utils import PcapReader, checksum
except Exception as error:  # any import failure means no check was run
    fail_now(f"scapy cannot be imported ({error})")


# --------------------------------------------------------------------------
# Expected-content file
# --------------------------------------------------------------------------

def read_expect(path):
    """Lines of stream, sequence, length and CRC, and whether the file ends
    with the line that the testbench writes once the test has passed."""
    rows = []
    complete = False
    with open(path) as handle:
        lines = handle.readlines()
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "end":
            if len(fields) != 2 or int(fields[1]) != len(rows):
                raise ValueError(f"line {number}: end count does not match")
            complete = True
            continue
        # The last line of a file cut by a time-out may be partial
        if not complete and number == len(lines) and not line.endswith("\n"):
            print(f"NOTE pcap_check: {os.path.basename(path)}: partial last line {number} ignored")
            continue
        if complete or len(fields) != 4:
            raise ValueError(f"line {number}: cannot parse '{line.strip()}'")
        rows.append((int(fields[0]), int(fields[1]), int(fields[2]), int(fields[3], 16)))
    return rows, complete


# --------------------------------------------------------------------------
# Frame fields
# --------------------------------------------------------------------------

def udp_checksum(ip_layer, udp_bytes, ipv6):
    zeroed = udp_bytes[:6] + b"\x00\x00" + udp_bytes[8:]
    if ipv6:
        value = in6_chksum(17, ip_layer, zeroed)
    else:
        value = in4_chksum(17, ip_layer, zeroed)
    return 0xFFFF if value == 0 else value


def check_frame(raw):
    """Returns (problems, stream, seq, payload) of one frame."""
    problems = []
    frame = Ether(raw)
    layer = frame.payload
    ether_type = frame.type
    if isinstance(layer, Dot1Q):
        ether_type = layer.type
        layer = layer.payload
    header_end = len(raw) - len(bytes(layer))

    if ether_type == 0x0800 and isinstance(layer, IP):
        ipv6 = False
        ip_bytes = raw[header_end:]
        if layer.version != 4 or layer.ihl != 5:
            problems.append(f"IPv4 version {layer.version} IHL {layer.ihl}")
        if layer.len != len(ip_bytes):
            problems.append(f"IPv4 total length {layer.len}, frame carries {len(ip_bytes)}")
        if checksum(ip_bytes[:20]) != 0:
            problems.append(f"IPv4 header checksum {layer.chksum:#06x} wrong")
        if layer.proto != 17:
            problems.append(f"IPv4 protocol {layer.proto}")
        udp_offset = header_end + 20
    elif ether_type == 0x86DD and isinstance(layer, IPv6):
        ipv6 = True
        if layer.version != 6:
            problems.append(f"IPv6 version {layer.version}")
        if layer.plen != len(raw) - header_end - 40:
            problems.append(f"IPv6 payload length {layer.plen}, frame carries "
                            f"{len(raw) - header_end - 40}")
        if layer.nh != 17:
            problems.append(f"IPv6 next header {layer.nh}")
        udp_offset = header_end + 40
    else:
        return [f"EtherType {ether_type:#06x} is neither IPv4 nor IPv6"], None, None, None

    udp_bytes = raw[udp_offset:]
    if len(udp_bytes) < 8 + APP_HEADER_BYTES:
        return problems + [f"{len(udp_bytes)} bytes after the IP header"], None, None, None
    udp = UDP(udp_bytes)
    if udp.len != len(udp_bytes):
        problems.append(f"UDP length {udp.len}, frame carries {len(udp_bytes)}")
    expected = udp_checksum(layer, udp_bytes, ipv6)
    if udp.chksum != expected:
        problems.append(f"UDP checksum {udp.chksum:#06x}, expected {expected:#06x}")

    app = udp_bytes[8:8 + APP_HEADER_BYTES]
    payload = udp_bytes[8 + APP_HEADER_BYTES:]
    frame_type = app[0] >> 4
    flags = app[0] & 0xF
    if frame_type not in (TYPE_DATA, TYPE_PARITY):
        problems.append(f"application header type {frame_type}")
    word = int.from_bytes(app[2:4], "big")
    stream = word >> 9
    if word & 1:
        problems.append("application header bit 0 of the word at offset 2 set")
    length = int.from_bytes(app[14:18], "big") & 0x3FFF
    if length != len(payload):
        problems.append(f"application header length {length}, frame carries {len(payload)}")
    seq = int.from_bytes(app[4:8], "big")
    release = int.from_bytes(app[8:12], "big")
    if frame_type == TYPE_DATA and ((seq - release) & 0xFFFFFFFF) >= 1 << 31:
        problems.append(f"release point {release} after sequence number {seq}")
    if flags & FLAG_PROBE:
        if length != 0 or int.from_bytes(app[20:28], "big") != 0:
            problems.append("probe with a payload or a sample time")
        if flags & FLAG_RETX:
            problems.append("probe with the retransmission flag")
    if flags & (FLAG_RETX | FLAG_PROBE):
        if int.from_bytes(app[12:14], "big") != 0 or (int.from_bytes(app[14:18], "big") >> 14) != 0 \
                or (word >> 1) & 7:
            problems.append("retransmission or probe with group fields set")
    return problems, stream, seq, payload


# --------------------------------------------------------------------------
# Files
# --------------------------------------------------------------------------

def check_file(path, report):
    """Checks one pcap file. Returns the number of frames and of bad frames."""
    name = os.path.basename(path)
    expect_path = path[:-len(".pcap")] + ".expect"
    if not os.path.exists(expect_path):
        report(f"{name}: no expected-content file {os.path.basename(expect_path)}")
        return 0, 1
    try:
        rows, complete = read_expect(expect_path)
    except (OSError, ValueError) as error:
        report(f"{os.path.basename(expect_path)}: {error}")
        return 0, 1

    # A simulation killed by its time-out leaves its pcap file unflushed. The
    # test itself is failed for it, so the empty file is noted, not read.
    if not complete and os.path.getsize(path) == 0:
        print(f"NOTE pcap_check: {name}: empty, its test stopped early")
        return 0, 0

    frames = 0
    bad = 0
    try:
        with PcapReader(path) as reader:
            for index, packet in enumerate(reader):
                frames += 1
                raw = bytes(packet)
                wire = getattr(packet, "wirelen", None) or len(raw)
                if not complete and len(raw) < wire:
                    print(f"NOTE pcap_check: {name} frame {index}: record cut by a time-out")
                    continue
                try:
                    problems, stream, seq, payload = check_frame(raw)
                except Exception as error:  # a frame scapy cannot dissect is bad
                    problems, stream = [f"cannot dissect ({error})"], None
                if stream is not None and index < len(rows):
                    want_stream, want_seq, want_length, want_crc = rows[index]
                    if (stream, seq) != (want_stream, want_seq):
                        problems.append(f"stream {stream} seq {seq}, the model sent stream "
                                        f"{want_stream} seq {want_seq}")
                    if len(payload) != want_length or zlib.crc32(payload) != want_crc:
                        problems.append(f"payload of {len(payload)} bytes differs from the "
                                        f"model's {want_length} bytes")
                elif index >= len(rows) and complete:
                    problems.append("frame beyond those the model predicted")
                if problems:
                    bad += 1
                    report(f"{name} frame {index}: " + "; ".join(problems))
    except Exception as error:  # an unreadable file is a failed check
        report(f"{name}: cannot read ({error})")
        return frames, bad + 1

    if complete and frames != len(rows):
        report(f"{name}: {frames} frames, the model predicted {len(rows)}")
        bad += 1
    if not complete:
        print(f"NOTE pcap_check: {name}: its test stopped early, so {frames - min(frames, len(rows))} "
              f"of {frames} frames got the field checks only")
    return frames, bad


def main():
    if len(sys.argv) != 2:
        fail_now("usage: check_pcap.py <pcap folder>")
    paths = sorted(glob.glob(os.path.join(sys.argv[1], "*.pcap")))
    if not paths:
        fail_now(f"no pcap files in {sys.argv[1]}")

    reports = []

    def report(text):
        reports.append(text)
        if len(reports) <= MAX_REPORTS:
            print(f"NOTE pcap_check: {text}")

    frames = 0
    bad = 0
    for path in paths:
        file_frames, file_bad = check_file(path, report)
        frames += file_frames
        bad += file_bad
    print(f"NOTE pcap_check: {frames} frames in {len(paths)} files")
    if bad:
        fail_now(f"{bad} bad frames or files, first: {reports[0]}")
    print("PASS pcap_check")


if __name__ == "__main__":
    main()
