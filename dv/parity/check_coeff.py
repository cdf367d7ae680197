#!/usr/bin/env python3
# ==========================================================================
# check_coeff.py : coefficient table against galois and reedsolo
# ==========================================================================
"""Check rtl/core/jsn_parity_coeff_pkg.sv.

The table is recomputed with galois from its definition, and the definition
itself is checked against reedsolo's systematic encoder for every k and r.
"""

import argparse
import random
import re
import sys

try:
    import galois
    import numpy as np
    import reedsolo
except ImportError as error:
    print("FAIL coeff-galois: %s" % error)
    print("FAIL coeff-reedsolo: %s" % error)
    sys.exit(1)

PRIM = 0x11D
MAX_R = 4
MAX_K = 32


def parse_table(path):
    text = open(path).read()
    body = text[text.index("ParityCoeff["):]
    values = [int(v, 16) for v in re.findall(r"8'h([0-9a-fA-F]{2})", body)]
    if len(values) != MAX_R * MAX_R * MAX_K:
        raise ValueError("%d table values in %s" % (len(values), path))
    table = {}
    for n, value in enumerate(values):
        r = n // (MAX_R * MAX_K) + 1
        p = (n // MAX_K) % MAX_R
        e = n % MAX_K
        table[(r, p, e)] = value
    return table


def galois_table():
    field = galois.GF(2**8, irreducible_poly=PRIM)
    alpha = field.primitive_element
    expected = {}
    for r in range(1, MAX_R + 1):
        g = galois.Poly([1], field=field)
        for j in range(r):
            g *= galois.Poly([1, -(alpha**j)], field=field)
        for e in range(MAX_K):
            remainder = galois.Poly.Degrees([e + r], field=field) % g
            coeffs = remainder.coeffs[::-1]
            for p in range(MAX_R):
                degree = r - 1 - p
                value = 0
                if p < r and degree < len(coeffs):
                    value = int(coeffs[degree])
                expected[(r, p, e)] = value
    return field, expected


def check_galois(table, expected):
    bad = [key for key in expected if table[key] != expected[key]]
    if bad:
        r, p, e = bad[0]
        print("FAIL coeff-galois: %d entries differ, first c(%d, %d, %d) = %02x, expected %02x"
              % (len(bad), r, p, e, table[bad[0]], expected[bad[0]]))
        return False
    print("PASS coeff-galois")
    return True


def check_reedsolo(expected, field, trials):
    # Definition against the encoder, short messages padded to k with zeros
    generator = random.Random(11)
    reedsolo.init_tables(prim=PRIM, generator=2, c_exp=8)
    failures = 0
    cases = 0
    for r in range(1, MAX_R + 1):
        gen = reedsolo.rs_generator_poly(r, fcr=0, generator=2)
        for k in range(1, MAX_K + 1):
            for _ in range(trials):
                present = generator.randint(1, k)
                message = [generator.randrange(256) for _ in range(present)]
                message += [0] * (k - present)
                encoded = reedsolo.rs_encode_msg(bytearray(message), r, fcr=0, gen=gen)
                parity = list(encoded[k:])
                for p in range(r):
                    total = field(0)
                    for i in range(k):
                        total += field(expected[(r, p, k - 1 - i)]) * field(message[i])
                    if int(total) != parity[p]:
                        failures += 1
                cases += 1
    if failures:
        print("FAIL coeff-reedsolo: %d parity symbols differ over %d messages" % (failures, cases))
        return False
    print("PASS coeff-reedsolo (%d messages)" % cases)
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="rtl/core/jsn_parity_coeff_pkg.sv")
    parser.add_argument("--trials", type=int, default=8)
    args = parser.parse_args()
    try:
        table = parse_table(args.table)
    except (OSError, ValueError) as error:
        print("FAIL coeff-galois: %s" % error)
        return 1
    field, expected = galois_table()
    ok = check_galois(table, expected)
    ok = check_reedsolo(expected, field, args.trials) and ok
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
