#!/usr/bin/env python3
"""Write an abstract LEF view of a boundary model, so that OpenROAD links the model's cell."""
import re
import sys
from pathlib import Path


def main():
    lib_path, lef_path = Path(sys.argv[1]), Path(sys.argv[2])
    text = lib_path.read_text()
    cell = re.search(r'cell \("?([A-Za-z0-9_$]+)"?\)', text)
    if cell is None:
        sys.exit(f"model_lef: no cell in {lib_path}")

    # Collect every bit pin with its direction
    pins = []
    for match in re.finditer(r'pin\("([^"]+)"\)\s*\{\s*direction : (input|output|inout);', text):
        pins.append((match.group(1), match.group(2).upper()))
    if not pins:
        sys.exit(f"model_lef: no pins in {lib_path}")

    # Place every pin on one small shape, which timing before placement never reads
    lines = ['VERSION 5.8 ;', 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', f"MACRO {cell.group(1)}",
             "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", "  SIZE 100 BY 100 ;"]
    for name, direction in pins:
        lines += [f"  PIN {name}", f"    DIRECTION {direction} ;", "    USE SIGNAL ;", "    PORT",
                  "      LAYER M4 ;", "        RECT 0 0 0.024 0.024 ;", "    END", f"  END {name}"]
    lines += [f"END {cell.group(1)}", "END LIBRARY", ""]
    lef_path.write_text("\n".join(lines))
    print(f"model_lef: {len(pins)} pins of {cell.group(1)} written to {lef_path}")


if __name__ == "__main__":
    main()
