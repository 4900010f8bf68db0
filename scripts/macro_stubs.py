#!/usr/bin/env python3
"""Write port-only declarations of the macro models, so that synthesis sees the macros as black boxes."""
import re
import sys
from pathlib import Path


def stub(text):
    match = re.search(r"^module\s+(\w+)\s*\((.*?)\);", text, re.S | re.M)
    if not match:
        return None
    return f"module {match.group(1)} ({match.group(2)});\nendmodule\n"


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: macro_stubs.py OUT.sv MODEL.sv...")
    out = []
    for name in sys.argv[2:]:
        text = Path(name).read_text()
        if not re.search(r"^module\s+fake", text, re.M):
            continue
        body = stub(text)
        if body is None:
            sys.exit(f"macro_stubs.py: no port list found in {name}")
        out.append(body)
    if not out:
        sys.exit("macro_stubs.py: no macro models given")
    Path(sys.argv[1]).write_text("// port-only declarations written by scripts/macro_stubs.py\n" + "\n".join(out))


if __name__ == "__main__":
    main()
