#!/usr/bin/env python3
# ==========================================================================
# check_gf_mul.py : multiplier products against galois
# ==========================================================================
"""Check the 65,536 products dumped by tb_gf_mul against galois."""

import sys

try:
    import galois
    import numpy as np
except ImportError as error:
    print("FAIL gf-mul-galois: %s" % error)
    sys.exit(1)


def main():
    if len(sys.argv) != 2:
        print("FAIL gf-mul-galois: usage check_gf_mul.py DUMP")
        return 1
    seen = np.zeros((256, 256), dtype=bool)
    got = np.zeros((256, 256), dtype=np.int64)
    try:
        with open(sys.argv[1]) as dump:
            for number, line in enumerate(dump, 1):
                fields = line.split()
                if len(fields) != 3:
                    print("FAIL gf-mul-galois: line %d unparsed: %r" % (number, line))
                    return 1
                a, b, product = (int(field, 16) for field in fields)
                seen[a, b] = True
                got[a, b] = product
    except OSError as error:
        print("FAIL gf-mul-galois: %s" % error)
        return 1
    if not seen.all():
        print("FAIL gf-mul-galois: %d products missing" % int((~seen).sum()))
        return 1
    field = galois.GF(2**8, irreducible_poly=0x11D)
    values = np.arange(256)
    expected = np.array(field(values)[:, None] * field(values)[None, :], dtype=np.int64)
    wrong = np.argwhere(got != expected)
    if len(wrong):
        a, b = wrong[0]
        print("FAIL gf-mul-galois: %d products differ, first %02x * %02x = %02x, expected %02x"
              % (len(wrong), a, b, got[a, b], expected[a, b]))
        return 1
    print("PASS gf-mul-galois (65536 products)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
