#!/usr/bin/env python3
# ==========================================================================
# check_parity.py : parity rows of tb_parity against reedsolo
# ==========================================================================
"""Check the groups dumped by tb_parity.

Every column of every row read out is compared with reedsolo's systematic
encoder (prim 0x11d, fcr 0), missing frames counting as zero. The row
checksum is compared with an independent ones'-complement sum, and the beat
layout (metadata beat, keep, last, zero bytes past the row length) is checked.
"""

import argparse
import sys

try:
    import reedsolo
except ImportError as error:
    print("FAIL parity-reedsolo%s: %s" % ("", error))
    sys.exit(1)

PRIM = 0x11D
META_BYTES = 16
BEAT_BYTES = 32


class Group:
    def __init__(self, ctx, k, r, n):
        self.ctx, self.k, self.r, self.n = ctx, k, r, n
        self.meta = {}
        self.payload = {}
        self.length = {}
        self.rows = {}
        self.done = False


def beat_bytes(text):
    return int(text, 16).to_bytes(BEAT_BYTES, "little")


def parse(path):
    groups = {}
    empty = []
    summary = None
    current_rows = {}
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            try:
                if tag == "G":
                    gid, ctx, k, r, n = map(int, fields[1:6])
                    groups[gid] = Group(ctx, k, r, n)
                elif tag == "F":
                    gid, index, length = map(int, fields[1:4])
                    group = groups[gid]
                    group.meta[index] = int(fields[4], 16).to_bytes(META_BYTES, "little")
                    group.length[index] = length
                    group.payload[index] = bytearray()
                elif tag == "P":
                    gid, index, offset = map(int, fields[1:4])
                    payload = groups[gid].payload[index]
                    if len(payload) != offset * BEAT_BYTES:
                        raise ValueError("beat %d out of order" % offset)
                    payload += beat_bytes(fields[4])
                elif tag == "R":
                    gid, row, length = map(int, fields[1:4])
                    record = {"length": length, "csum": int(fields[4], 16), "beats": []}
                    if gid < 0:
                        empty.append(record)
                    else:
                        groups[gid].rows[row] = record
                    current_rows[(gid, row)] = record
                elif tag == "B":
                    gid, row = int(fields[1]), int(fields[2])
                    current_rows[(gid, row)]["beats"].append(
                        (int(fields[3], 16), int(fields[4]), beat_bytes(fields[5])))
                elif tag == "E":
                    groups[int(fields[1])].done = True
                elif tag == "Z":
                    pass
                elif tag == "S":
                    summary = (int(fields[1]), int(fields[2]))
                else:
                    raise ValueError("unknown tag")
            except (ValueError, KeyError, IndexError) as error:
                raise ValueError("line %d unparsed (%s): %r" % (number, error, line[:80]))
    return groups, empty, summary


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def check_group(gid, group, generators, report):
    k, r = group.k, group.r
    if len(group.meta) != group.n:
        report("layout", "group %d: %d frames dumped, %d expected" % (gid, len(group.meta), group.n))
        return 0
    row_length = max(group.length.values())
    beats_expected = 1 + (row_length + BEAT_BYTES - 1) // BEAT_BYTES

    # Data columns, frame i at position i and missing frames zero
    metadata = [group.meta.get(i, bytes(META_BYTES)) for i in range(k)]
    payload = [bytes(group.payload[i][:group.length[i]]) if i in group.payload else b"" for i in range(k)]

    expected = [bytearray(META_BYTES + row_length) for _ in range(r)]
    gen = generators[r]
    for column in range(META_BYTES + row_length):
        if column < META_BYTES:
            message = bytearray(frame[column] for frame in metadata)
        else:
            offset = column - META_BYTES
            message = bytearray(frame[offset] if offset < len(frame) else 0 for frame in payload)
        parity = reedsolo.rs_encode_msg(message, r, fcr=0, gen=gen)[k:]
        for p in range(r):
            expected[p][column] = parity[p]

    columns = 0
    for p in range(r):
        record = group.rows.get(p)
        if record is None:
            report("layout", "group %d: row %d not read" % (gid, p))
            continue
        beats = record["beats"]
        if record["length"] != row_length:
            report("layout", "group %d row %d: length %d, expected %d"
                   % (gid, p, record["length"], row_length))
        if len(beats) != beats_expected:
            report("layout", "group %d row %d: %d beats, expected %d" % (gid, p, len(beats), beats_expected))
            continue
        lasts = [last for _, last, _ in beats]
        if lasts != [0] * (beats_expected - 1) + [1]:
            report("layout", "group %d row %d: last flags %s" % (gid, p, lasts))
        keep, _, data = beats[0]
        if keep != (1 << META_BYTES) - 1 or any(data[META_BYTES:]):
            report("layout", "group %d row %d: metadata beat keep %08x or padding not zero" % (gid, p, keep))
        got = bytearray(data[:META_BYTES])
        for number, (keep, _, data) in enumerate(beats[1:]):
            valid = min(BEAT_BYTES, row_length - number * BEAT_BYTES)
            if keep != (1 << valid) - 1:
                report("layout", "group %d row %d beat %d: keep %08x for %d bytes" % (gid, p, number, keep, valid))
            if any(data[valid:]):
                report("zero", "group %d row %d beat %d: bytes past the row length not zero" % (gid, p, number))
            got += data[:valid]
        if got != expected[p]:
            wrong = [c for c in range(len(got)) if got[c] != expected[p][c]]
            where = "metadata" if wrong[0] < META_BYTES else "payload byte %d" % (wrong[0] - META_BYTES)
            report("reedsolo", "group %d (ctx %d k %d r %d n %d) row %d: %d columns differ, first at %s"
                   % (gid, group.ctx, k, r, group.n, p, len(wrong), where))
        reference = ones_sum(bytes(expected[p]))
        if record["csum"] % 0xFFFF != reference % 0xFFFF:
            report("csum", "group %d row %d: checksum %04x, independent sum %04x"
                   % (gid, p, record["csum"], reference))
        columns += len(got)
    return columns


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--label", default="")
    parser.add_argument("--min-groups", type=int, default=1)
    args = parser.parse_args()
    label = args.label
    names = ["reedsolo", "csum", "layout", "zero"]
    failures = {name: [] for name in names}

    def report(name, text):
        failures[name].append(text)

    try:
        groups, empty, summary = parse(args.dump)
    except (OSError, ValueError) as error:
        for name in names:
            print("FAIL parity-%s%s: %s" % (name, label, error))
        return 1

    reedsolo.init_tables(prim=PRIM, generator=2, c_exp=8)
    generators = {r: reedsolo.rs_generator_poly(r, fcr=0, generator=2) for r in range(1, 5)}

    done = [gid for gid in sorted(groups) if groups[gid].done]
    aborted = len(groups) - len(done)
    columns = sum(check_group(gid, groups[gid], generators, report) for gid in done)

    # Empty context after reset: one zero metadata beat
    for record in empty:
        beats = record["beats"]
        if record["length"] != 0 or record["csum"] % 0xFFFF != 0 or len(beats) != 1 or \
                beats[0][1] != 1 or any(beats[0][2]):
            report("zero", "context read after reset is not empty")
    if not empty:
        report("zero", "no empty-context readout in the dump")

    if summary is None or summary[0] != len(done):
        report("layout", "summary line %s does not match %d finished groups" % (summary, len(done)))
    if len(done) < args.min_groups:
        report("reedsolo", "%d groups checked, at least %d expected" % (len(done), args.min_groups))

    status = 0
    for name in names:
        if failures[name]:
            status = 1
            print("FAIL parity-%s%s: %s" % (name, label, failures[name][0]))
            for text in failures[name][1:5]:
                print("  %s" % text)
        else:
            print("PASS parity-%s%s" % (name, label))
    print("parity check%s: %d groups, %d row columns, %d groups cut by reset"
          % (label, len(done), columns, aborted))
    return status


if __name__ == "__main__":
    sys.exit(main())
