#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py
# Draws one-line RTL faults into the mutant table
# ============================================================================
"""Lists every unit RTL line that one operator of OPERATORS can change, draws
lines with shuf (fixed random source) half from control logic and half from
data paths, and appends the new rows to dv/mutants/mutants.tsv. Existing
rows are kept, so a later draw only adds rows."""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNIT_DIRS = ["rtl/ingress", "rtl/link", "rtl/egress", "rtl/top"]
SKIP_FILES = {"gsf_top.v", "gsf_top_links.v", "gsf_top_small.v", "gsf_top_large.v"}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![!=<>])!(?!=)", ""),
    (r"~", ""),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|_valid|_ready|state|_reg\s*<=\s*1'b|_next\s*=\s*1'b|\bpop\b|\bpush\b|grant|accept")


def candidates():
    rows = []
    for folder in UNIT_DIRS:
        for path in sorted((ROOT / folder).glob("*.v")):
            if path.name in SKIP_FILES:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//", 1)[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "wire", "reg ",
                                                        "localparam", "parameter", "`",
                                                        "module", "end", "begin", "genvar")):
                    continue
                if "<=" not in code and "=" not in code and "if" not in code:
                    continue
                # Nonblocking assignments keep their "<=": only the right side is mutated
                target, arrow, rest = code.partition("<=")
                offset = len(target) + len(arrow) if arrow and "(" not in target else 0
                for pattern, replacement in OPERATORS:
                    match = re.compile(pattern).search(code, offset)
                    if match:
                        new = text[:match.start()] + replacement + text[match.end():]
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((f"{path.relative_to(ROOT)}:{number}", kind, text, new))
                        break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["sh", "-c", f"yes {seed} | head -c 1048576"],
                            stdout=subprocess.PIPE).stdout
    source_file = ROOT / "build" / "mutants" / "random_source"
    source_file.parent.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_file}"],
                            input="\n".join(lines) + "\n", stdout=subprocess.PIPE, text=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="garryowen")
    options = parser.parse_args()

    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    taken = {row[1] for row in existing}
    pool = [row for row in candidates() if row[0] not in taken]
    by_kind = {"control": [], "data": []}
    for row in pool:
        by_kind[row[1]].append(row[0])
    index = {row[0]: row for row in pool}
    drawn = []
    for kind in ("control", "data"):
        drawn += shuf(by_kind[kind], options.count // 2, f"{options.seed}-{kind}")

    rows = existing[:]
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    for location in drawn:
        _, kind, old, new = index[location]
        rows.append([f"M{next_id:02d}", location, kind, old.strip(), new.strip(), "-"])
        next_id += 1
    header = "id\tlocation\tkind\told\tnew\ttest"
    TABLE.write_text(header + "\n" + "\n".join("\t".join(row) for row in rows) + "\n")
    print(f"{len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
