#!/usr/bin/env python3
# ==========================================================================
# verilator_cells.py : PDK cell models made ready for Verilator
# ==========================================================================
"""Write the IHP SG13G2 standard cell models with their timing removed.

Verilator ignores specify blocks, which leaves the delayed copies of the
clock and data pins (delayed_CLK and so on) undriven, so no register of the
PDK models ever clocks. Each delayed net is tied to its pin instead, as
Icarus does with -gno-specify. The cell functions and primitives are kept.
"""

import argparse
import re
import sys


def convert(text):
    text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)

    def tie_delayed(match):
        body = match.group(0)
        pins = sorted(set(re.findall(r"\bdelayed_(\w+)", body)))
        ties = "".join(f"\tassign delayed_{pin} = {pin};\n" for pin in pins)
        return body[: -len("endmodule")] + ties + "endmodule"

    return re.sub(r"^module\b.*?^endmodule", tie_delayed, text, flags=re.S | re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source", help="sg13g2_stdcell.v of the PDK")
    parser.add_argument("output")
    arguments = parser.parse_args()

    with open(arguments.source, encoding="utf-8") as source:
        text = source.read()
    converted = convert(text)
    if re.search(r"\bspecify\b", converted) or "assign delayed_" not in converted:
        sys.exit(f"FAIL verilator_cells: unexpected layout of {arguments.source}")
    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write("// Written by dv/gls/verilator_cells.py from the PDK cell models\n")
        output.write(converted)


if __name__ == "__main__":
    main()
