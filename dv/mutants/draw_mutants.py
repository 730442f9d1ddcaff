#!/usr/bin/env python3
"""Mutant draw for the unit RTL."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "known"]
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the product,\n"
          "# and the test named in its row must fail on that copy. A row whose test reads\n"
          "# equivalence:MODULE is instead proved equal to the RTL at that module of the formal build.\n")


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))

# Units and the files that belong to them
UNITS = {
    "timebase": ["tct_timebase.sv"],
    "link_rx": ["tct_link_*.sv"],
    "calib": ["tct_calib.sv"],
    "seed": ["tct_seed*.sv"],
    "compact": ["tct_compact*.sv"],
    "single": ["tct_single*.sv", "tct_pde_table*.sv"],
    "trig_out": ["tct_trig_out*.sv", "tct_trig_scaler*.sv"],
    "readout": ["tct_readout*.sv"],
    "csr": ["tct_csr*.sv"],
    "position": ["tct_position*.sv"],
    "pair": ["tct_pair*.sv"],
    "hodo": ["tct_hodo*.sv"],
    "mult_calib": ["tct_mult_calib*.sv"],
    "hist": ["tct_hist*.sv"],
}

# Operators, tried in this order on a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])(?!\s*1\s*[\]:])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

STRUCTURE = re.compile(r"(\bfor\s*\(|begin\s*:\s*g_|\bcase\b)")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[A-Za-z_][\w\[\]\.:+\-*'() ]*(<=|=)(?!=)")
CONTROL_WORDS = re.compile(r"\b(if|else|case|valid|ready|enable|en|state|pending|last|lock|full|empty|"
                           r"phase|commit|late|fire|we|re|push|pop|start|done|busy)\w*\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"function|endfunction|generate|endgenerate|genvar|logic|assert|assume|cover|a_|c_|"
                  r"default|begin|end\b|always|initial|assign\s+o_mon)")


def unit_files():
    files = []
    for unit, patterns in UNITS.items():
        seen = set()
        for pattern in patterns:
            for path in sorted((ROOT / "rtl").glob(pattern)):
                if path not in seen:
                    seen.add(path)
                    files.append((unit, path))
    return files


def in_assertions(lines, index):
    for line in lines[:index]:
        if line.strip().startswith("`ifndef SYNTHESIS"):
            return True
    return False


def outside_brackets(pattern, code, start):
    # Leave bit selects alone, where a fault only changes widths
    for match in re.compile(pattern).finditer(code, start):
        depth = code[:match.start()].count("[") - code[:match.start()].count("]")
        if depth == 0:
            return match
    return None


def candidates():
    rows = []
    for unit, path in unit_files():
        lines = path.read_text().splitlines()
        for index, text in enumerate(lines):
            # Skip elaboration-time structure, where a fault changes the design's shape
            if SKIP.match(text) or in_assertions(lines, index) or STRUCTURE.search(text):
                continue
            code = text.split("//")[0]
            # Mutate only the right-hand side of an assignment
            start = 0
            assignment = ASSIGNMENT.match(code)
            if assignment:
                start = assignment.end()
            for pattern, replacement in OPERATORS:
                match = outside_brackets(pattern, code, start)
                if match:
                    new = code[:match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append({"unit": unit, "kind": kind, "file": str(path.relative_to(ROOT)),
                                 "line": index + 1, "old": code.rstrip(), "new": new.rstrip()})
                    break
    return rows


def shuffled(keys, seed):
    text = "\n".join(keys) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True,
                            check=True).stdout
    random_file = ROOT / "build" / "mutants" / "random_source"
    random_file.parent.mkdir(parents=True, exist_ok=True)
    random_file.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={random_file}"], input=text, capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="thame")
    parser.add_argument("--unit", choices=sorted(UNITS), help="draw from this unit's files only")
    parser.add_argument("--kind", choices=["control", "data"], help="draw lines of this kind only")
    args = parser.parse_args()

    existing = read_table()
    # Skip lines already in the table, by number and by text, because edits may have moved them
    taken = {(row["file"], row["line"]) for row in existing} | {(row["file"], row["old"]) for row in existing}

    pool = [row for row in candidates()
            if (row["file"], str(row["line"])) not in taken and (row["file"], row["old"]) not in taken
            and args.unit in (None, row["unit"])]
    by_key = {f'{row["file"]}:{row["line"]}': row for row in pool}
    order = shuffled(sorted(by_key), args.seed)
    print(f"draw: {len(pool)} candidate lines in {len(unit_files())} files")

    # Take half from control lines and half from data lines
    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind:
        wanted = {"control": 0, "data": 0, args.kind: args.count}
    drawn = []
    for key in order:
        row = by_key[key]
        if wanted[row["kind"]] > 0:
            wanted[row["kind"]] -= 1
            drawn.append(row)
    if any(wanted.values()):
        print(f"draw: not enough candidate lines, missing {wanted}")
        return 1

    next_id = max([int(row["id"]) for row in existing] + [0]) + 1
    with TABLE.open("a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        if not existing:
            handle.write(HEADER)
            writer.writeheader()
        for row in drawn:
            row["id"] = next_id
            row["test"] = ""
            row["waiver"] = ""
            row["known"] = ""
            next_id += 1
            writer.writerow(row)
            print(f'draw: {row["id"]} {row["unit"]} {row["kind"]} {row["file"]}:{row["line"]}')
    return 0


if __name__ == "__main__":
    sys.exit(main())
