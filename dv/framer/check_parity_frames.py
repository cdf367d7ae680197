#!/usr/bin/env python3
# ==========================================================================
# check_parity_frames.py : framer parity payloads against reedsolo
# ==========================================================================
"""Check the parity frames that tb_framer received.

The dump holds every closed group (G), the metadata block and payload of
each whole member (M) and the payload of each whole parity frame (P). Every
byte column of the members' metadata blocks followed by their zero-padded
payloads is encoded with reedsolo (prim 0x11d, fcr 0, c_exp 8, nsym r), the
members as message symbols in index order and missing members as zero. The
parity symbol p of every column must equal byte column of parity frame p.
"""

import argparse
import os
import sys

try:
    import reedsolo
except ImportError as error:
    print(f"FAIL framer-parity-reedsolo: reedsolo is not installed ({error})")
    sys.exit(1)

PRIM = 0x11D
META_BYTES = 16


class Group:
    def __init__(self, k, r, sent, poisoned, max_length):
        self.k, self.r, self.sent = k, r, sent
        self.poisoned, self.max_length = poisoned, max_length
        self.members = {}
        self.parity = {}


def from_hex(text):
    return b"" if text == "-" else bytes.fromhex(text)


def parse(path, faults):
    groups = {}
    end = None
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                tag = fields[0]
                if tag == "G" and len(fields) == 7:
                    gid, k, r, sent, poisoned, max_length = map(int, fields[1:7])
                    groups[gid] = Group(k, r, sent, bool(poisoned), max_length)
                elif tag == "M" and len(fields) == 5:
                    gid, index = int(fields[1]), int(fields[2])
                    groups[gid].members[index] = (from_hex(fields[3]), from_hex(fields[4]))
                elif tag == "P" and len(fields) == 4:
                    gid, row = int(fields[1]), int(fields[2])
                    if row in groups[gid].parity:
                        faults.append(f"group {gid}: parity row {row} received twice")
                    groups[gid].parity[row] = from_hex(fields[3])
                elif tag == "END" and len(fields) == 3:
                    end = (int(fields[1]), int(fields[2]))
                else:
                    faults.append(f"{path}:{number}: unparsed line starting {line[:40]!r}")
            except (ValueError, KeyError) as error:
                faults.append(f"{path}:{number}: {error}")
    return groups, end


def check_group(gid, group, generators, faults):
    if group.poisoned:
        if group.parity:
            faults.append(f"group {gid}: poisoned, but {len(group.parity)} whole parity frames")
        return 0
    if sorted(group.parity) != list(range(group.r)):
        faults.append(f"group {gid}: parity rows {sorted(group.parity)}, expected 0 to {group.r - 1}")
        return 0
    length = max((len(payload) for _, payload in group.members.values()), default=0)
    if length != group.max_length:
        faults.append(f"group {gid}: longest member {length}, testbench noted {group.max_length}")
    blocks = []
    for index in range(group.k):
        meta, payload = group.members.get(index, (bytes(META_BYTES), b""))
        blocks.append(meta + payload + bytes(length - len(payload)))
    columns = META_BYTES + length
    for row, payload in group.parity.items():
        if len(payload) != columns:
            faults.append(f"group {gid} row {row}: {len(payload)} payload bytes, expected {columns}")
            return 0
    wrong = {row: [] for row in group.parity}
    for column in range(columns):
        message = bytearray(block[column] for block in blocks)
        parity = reedsolo.rs_encode_msg(message, group.r, fcr=0, gen=generators[group.r])[group.k:]
        for row, payload in group.parity.items():
            if payload[column] != parity[row]:
                wrong[row].append(column)
    for row, columns_wrong in wrong.items():
        if columns_wrong:
            faults.append(f"group {gid} (k {group.k} r {group.r} sent {group.sent}) row {row}: "
                          f"{len(columns_wrong)} columns differ, first {columns_wrong[0]}")
    return columns * group.r


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", default="framer-parity-reedsolo")
    parser.add_argument("directory")
    args = parser.parse_args()

    path = os.path.join(args.directory, "parity_frames.txt")
    if not os.path.exists(path):
        print(f"FAIL {args.label}: {path} is missing")
        return 1

    reedsolo.init_tables(prim=PRIM, generator=2, c_exp=8)
    generators = {r: reedsolo.rs_generator_poly(r, fcr=0, generator=2) for r in range(1, 5)}

    faults = []
    groups, end = parse(path, faults)
    if end is None:
        faults.append(f"{path}: no END line, the testbench did not finish")
    elif end[0] != len(groups):
        faults.append(f"{path}: {len(groups)} groups, testbench closed {end[0]}")
    elif end[1] != sum(len(group.parity) for group in groups.values()):
        faults.append(f"{path}: parity frame count differs from the testbench's {end[1]}")

    checked = 0
    symbols = 0
    for gid, group in sorted(groups.items()):
        count = check_group(gid, group, generators, faults)
        symbols += count
        checked += count > 0
    if checked == 0:
        faults.append(f"{path}: no group checked")

    if faults:
        for fault in faults[:20]:
            print(f"  {fault}")
        print(f"FAIL {args.label}: {len(faults)} faults")
        return 1
    poisoned = sum(group.poisoned for group in groups.values())
    print(f"PASS {args.label}: {checked} groups, {symbols} parity bytes, {poisoned} poisoned groups "
          f"without whole parity frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
