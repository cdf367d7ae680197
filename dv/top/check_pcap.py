#!/usr/bin/env python3
# ==========================================================================
# check_pcap.py : scapy and reedsolo check of the egress pcap frames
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

try:
    import reedsolo
except Exception as error:  # the parity columns cannot be checked without it
    fail_now(f"reedsolo cannot be imported ({error})")

FLAG_LAST_OF_GROUP = 2
METADATA_BYTES = 16
GF_PRIMITIVE = 0x11D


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


def group_fields(raw):
    """Application header fields that parity groups need, or None for a
    frame outside every group."""
    frame = Ether(raw)
    layer = frame.payload
    if isinstance(layer, Dot1Q):
        layer = layer.payload
    header_end = len(raw) - len(bytes(layer))
    udp_offset = header_end + (40 if isinstance(layer, IPv6) else 20)
    app = raw[udp_offset + 8:udp_offset + 8 + APP_HEADER_BYTES]
    frame_type = app[0] >> 4
    flags = app[0] & 0xF
    group = int.from_bytes(app[12:14], "big")
    if frame_type not in (TYPE_DATA, TYPE_PARITY) or group == 0 or flags & (FLAG_RETX | FLAG_PROBE):
        return None
    word = int.from_bytes(app[2:4], "big")
    fields = int.from_bytes(app[14:18], "big")
    return {
        "parity": frame_type == TYPE_PARITY,
        "flags": flags,
        "session": app[1],
        "stream": word >> 9,
        "r": (word >> 1) & 7,
        "seq": int.from_bytes(app[4:8], "big"),
        "group": group,
        "index": fields >> 26,
        "k": (fields >> 20) & 0x3F,
        "sent": (fields >> 14) & 0x3F,
        "length": fields & 0x3FFF,
        "sample": int.from_bytes(app[20:28], "big"),
        "payload": raw[udp_offset + 8 + APP_HEADER_BYTES:],
    }


# --------------------------------------------------------------------------
# Parity groups
# --------------------------------------------------------------------------

class Group:
    def __init__(self, key, first):
        self.key = key
        self.first = first
        self.members = {}
        self.parity = {}
        self.closed = False


def collect_groups(frames):
    """Groups of one file in wire order. A group ends with its last parity
    frame, and a member index seen twice starts a new group under the same
    number (a reset or a wrap of the group count)."""
    groups = []
    current = {}
    for index, fields in frames:
        key = (fields["stream"], fields["session"], fields["group"])
        group = current.get(key)
        slot = fields["index"]
        if group is None or group.closed or \
                (not fields["parity"] and (slot in group.members or group.parity)):
            group = Group(key, index)
            current[key] = group
            groups.append(group)
        if fields["parity"]:
            group.parity[slot] = fields
            if fields["flags"] & FLAG_LAST_OF_GROUP:
                group.closed = True
        else:
            group.members[slot] = fields
    return groups


def metadata(fields):
    return (fields["seq"].to_bytes(4, "big") + fields["sample"].to_bytes(8, "big")
            + fields["length"].to_bytes(2, "big") + bytes([fields["index"]])
            + bytes([fields["flags"] & FLAG_LAST_OF_GROUP]))


def check_group(group):
    """Returns (skip reason, problems) of one group."""
    if not group.parity:
        return "no parity frame in the pcap (aborted, or the test stopped first)", []
    some = next(iter(group.parity.values()))
    k, r, sent = some["k"], some["r"], some["sent"]
    problems = []
    for fields in list(group.parity.values()) + list(group.members.values()):
        if (fields["k"], fields["r"]) != (k, r):
            problems.append(f"k {fields['k']} r {fields['r']} in a group of k {k} r {r}")
    if problems:
        return None, problems
    missing = [i for i in range(sent) if i not in group.members]
    missing_parity = [k + p for p in range(r) if k + p not in group.parity]
    if missing or missing_parity:
        text = []
        if missing:
            text.append(f"members {missing} not in the pcap")
        if missing_parity:
            text.append(f"parity frames {missing_parity} not in the pcap")
        return "; ".join(text), []
    extra = [i for i in group.members if i >= sent]
    if extra or not 0 < sent <= k:
        return None, [f"{sent} members sent, members {sorted(group.members)} seen, k {k}"]

    width = METADATA_BYTES + max(group.members[i]["length"] for i in range(sent))
    blocks = []
    for i in range(sent):
        member = group.members[i]
        block = metadata(member) + member["payload"]
        blocks.append(block + bytes(width - len(block)))
        want_flags = FLAG_LAST_OF_GROUP if i == k - 1 else 0
        if member["flags"] & FLAG_LAST_OF_GROUP != want_flags:
            problems.append(f"member {i} flags {member['flags']:#x}")
    blocks += [bytes(width)] * (k - sent)
    for p in range(r):
        frame = group.parity[k + p]
        if frame["seq"] != group.members[0]["seq"]:
            problems.append(f"parity frame {k + p} seq {frame['seq']}, first member "
                            f"{group.members[0]['seq']}")
        if frame["sent"] != sent or frame["sample"] != 0:
            problems.append(f"parity frame {k + p} sent {frame['sent']} sample time {frame['sample']:#x}")
        if (frame["flags"] & FLAG_LAST_OF_GROUP != 0) != (p == r - 1):
            problems.append(f"parity frame {k + p} flags {frame['flags']:#x}")
        if len(frame["payload"]) != width:
            problems.append(f"parity frame {k + p} carries {len(frame['payload'])} bytes, "
                            f"expected {width}")
    if problems:
        return None, problems

    generator = reedsolo.rs_generator_poly(r, fcr=0)
    for column in range(width):
        message = bytearray(blocks[i][column] for i in range(k))
        parity = reedsolo.rs_encode_msg(message, r, fcr=0, gen=generator)[k:]
        for p in range(r):
            seen = group.parity[k + p]["payload"][column]
            if seen != parity[p]:
                return None, [f"parity frame {k + p} column {column}: {seen:#04x}, "
                              f"reedsolo gives {parity[p]:#04x}"]
    return None, []


def check_parity(name, frames, complete, report):
    """Checks every complete group of a file. Returns the groups checked,
    skipped and bad."""
    checked = skipped = bad = 0
    for group in collect_groups(frames):
        stream, session, number = group.key
        where = f"{name} stream {stream} group {number} (frame {group.first})"
        reason, problems = check_group(group)
        if reason is not None:
            skipped += 1
            print(f"NOTE pcap_check: {where}: skipped, {reason}")
        elif problems:
            bad += 1
            report(f"{where}: " + "; ".join(problems))
        else:
            checked += 1
    if not complete and skipped:
        print(f"NOTE pcap_check: {name}: its test stopped early, so {skipped} groups may be cut")
    return checked, skipped, bad


# --------------------------------------------------------------------------
# Files
# --------------------------------------------------------------------------

def check_file(path, report, totals):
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
    members = []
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
                elif stream is not None:
                    fields = group_fields(raw)
                    if fields is not None:
                        members.append((index, fields))
    except Exception as error:  # an unreadable file is a failed check
        report(f"{name}: cannot read ({error})")
        return frames, bad + 1

    checked, skipped, group_bad = check_parity(name, members, complete, report)
    totals["checked"] += checked
    totals["skipped"] += skipped
    bad += group_bad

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

    reedsolo.init_tables(prim=GF_PRIMITIVE, generator=2, c_exp=8)
    totals = {"checked": 0, "skipped": 0}
    frames = 0
    bad = 0
    for path in paths:
        file_frames, file_bad = check_file(path, report, totals)
        frames += file_frames
        bad += file_bad
    print(f"NOTE pcap_check: {frames} frames in {len(paths)} files")
    print(f"NOTE pcap_check: {totals['checked']} parity groups checked against reedsolo, "
          f"{totals['skipped']} skipped")
    if bad:
        fail_now(f"{bad} bad frames or files, first: {reports[0]}")
    print("PASS pcap_check")


if __name__ == "__main__":
    main()
