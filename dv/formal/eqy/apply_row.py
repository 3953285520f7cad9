#!/usr/bin/env python3
"""Write the file of one mutant row, with its fault applied, to a build folder."""
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]


def main():
    ident, out = sys.argv[1], pathlib.Path(sys.argv[2])
    for line in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        row, _, _, path, number, _, old, new = line.split("\t")
        if row != ident:
            continue
        text = (ROOT / path).read_text().split("\n")
        if text[int(number) - 1] != old:
            sys.exit(f"apply_row: {ident} line {number} of {path} is gone")
        text[int(number) - 1] = new
        out.mkdir(parents=True, exist_ok=True)
        (out / pathlib.Path(path).name).write_text("\n".join(text))
        print(f"apply_row: {ident} applied to {out / pathlib.Path(path).name}")
        return
    sys.exit(f"apply_row: no row {ident}")


if __name__ == "__main__":
    main()
