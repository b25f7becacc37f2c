"""Case-file writer shared by the vector generators of dv/vectors (not a generator itself).

Each generator builds its list of cases (dicts) and calls main(): one JSON object per line,
written to the case file, or compared with the committed file under --check. The output
depends only on the cases (fixed separators, no dict reordering), not on the Python version.
"""

import argparse
import json
import pathlib
import sys


def render(cases):
    """The case file's text: one JSON object per line."""
    return "".join(json.dumps(c, separators=(", ", ": ")) + "\n" for c in cases)


def main(tool, doc, out, build, max_bytes=None):
    """Command line of a generator: write the case file, or compare it (--check).

    tool: the generator's name for messages; doc: its module docstring (first line: help);
    out: the default case file; build: returns the list of cases; max_bytes: size limit of
    the file (None: no limit). Returns the exit code.
    """
    ap = argparse.ArgumentParser(description=doc.splitlines()[0])
    ap.add_argument("--check", action="store_true",
                    help="regenerate in memory and compare with the committed file")
    ap.add_argument("--out", type=pathlib.Path, default=out, help="case file path")
    args = ap.parse_args()
    cases = build()
    text = render(cases)
    if max_bytes is not None and len(text) > max_bytes:
        print(f"{tool}: {len(text)} bytes, over the limit of {max_bytes}", file=sys.stderr)
        return 1
    n_fail = sum(c.get("expect") == "fail" for c in cases)
    summary = f"{len(cases)} cases, {n_fail} forged"
    if args.check:
        try:
            old = args.out.read_text()
        except OSError as e:
            print(f"{tool}: cannot read {args.out}: {e}", file=sys.stderr)
            return 1
        if old != text:
            print(f"{tool}: {args.out} differs from the generator output", file=sys.stderr)
            return 1
        print(f"{tool}: {args.out} matches ({summary})")
        return 0
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    print(f"{tool}: wrote {summary} ({len(text)} bytes) to {args.out}")
    return 0
