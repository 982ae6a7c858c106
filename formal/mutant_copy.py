#!/usr/bin/env python3
"""Write one row of dv/mutants/mutants.tsv applied to a copy of its file, with the module renamed."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from run import locate, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id")
    parser.add_argument("output", help="file to write")
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] == args.row]
    if not rows:
        raise SystemExit(f"row {args.row} is not in the table")
    row = rows[0]
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        raise SystemExit(f"row {args.row}: old text not found in {row['file']}")
    lines[index] = lines[index].replace(row["old"], row["new"], 1)

    text = "".join(lines)
    module = Path(row["file"]).stem
    text, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M)
    if renamed != 1:
        raise SystemExit(f"row {args.row}: module {module} not found once")
    Path(args.output).parent.mkdir(parents=True, exist_ok=True)
    Path(args.output).write_text(text)
    print(f"row {args.row}: {row['file']} line {index + 1} mutated into {args.output}")


if __name__ == "__main__":
    main()
