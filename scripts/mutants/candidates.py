#!/usr/bin/env python3
"""List the lines of RTL files that an operator applies to.

Output: one line per candidate, 'control|data<TAB>file<TAB>line'. Only
statements inside modules are taken: no declarations, comments, ports,
assertions, resets, loop headers or includes.
"""
import re
import sys

from operators import CONTROL_WORDS, mutate

SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
    r"logic|typedef|genvar|function|endfunction|package|endpackage|\)|\.)")


def main(files):
    for path in files:
        with open(path) as handle:
            checks_only = False
            for number, text in enumerate(handle, start=1):
                # Assertion-only code is not built, so it takes no mutant.
                if text.startswith("`ifdef VY_ASSERTIONS_ON"):
                    checks_only = True
                elif checks_only and text.startswith("`endif"):
                    checks_only = False
                if checks_only or SKIP.match(text) or re.search(
                        r"VY_ASSERT|VY_COVER|assert|cover|\|->|\|=>|\$past|\$stable|"
                        r"\$isunknown|rst_n|posedge|^\s*for\s*\(", text):
                    continue
                if not text.strip() or mutate(text.rstrip("\n")) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                print(f"{kind}\t{path}\t{number}")


if __name__ == "__main__":
    main(sys.argv[1:])
