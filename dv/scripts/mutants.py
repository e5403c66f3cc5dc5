#!/usr/bin/env python3
"""Draws mutant lines into the mutant table, and applies one row to a copy."""
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
# Highest identifier of a dropped row
RETIRED_MAX = 36
NOTE = "# Deliberate test bugs: each row is applied to a copy of the RTL only, to show that its test catches it"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest"


def table_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return lines[1:]

# Unit test that each RTL file answers to
UNITS = [
    ("otoe_sess_table", "sess_table", "unit-sess_table"),
    ("otoe_timer_", "timer_wheel", "unit-sess_table"),
    ("otoe_sess_exec", "sess_exec", "unit-sess_exec"),
    ("otoe_exec_", "sess_exec", "unit-sess_exec"),
    ("otoe_rx_", "rx_path", "unit-rx_parse"),
    ("otoe_fast_path", "fast_path", "unit-fast_path"),
    ("otoe_tpl_store", "fast_path", "unit-fast_path"),
    ("otoe_tx_out", "fast_path", "unit-fast_path"),
    ("otoe_tx_", "tx_sched", "unit-tx_sched"),
    ("otoe_rtx_", "rtx_buf", "unit-rtx_buf"),
    ("otoe_host_dma", "host_dma", "unit-host_dma"),
    ("otoe_dma_", "host_dma", "unit-host_dma"),
    ("otoe_regs", "regs", "test-top"),
]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
]

CONTROL = re.compile(r"\b(if|case)\b|==|!=|&&|\|\||valid|ready|state|_fire\b")
SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|input\b|output\b|inout\b|wire\b|reg\b|integer\b|localparam\b|"
    r"parameter\b|module\b|endmodule\b|function\b|endfunction\b|begin\b|end\b|else\s*$|"
    r"else begin|endcase\b|default\b|always\b|assert\b|for\b|\.|\))"
)


def unit_of(name):
    for prefix, unit, test in UNITS:
        if name.startswith(prefix):
            return unit, test
    return None, None


def candidates():
    rows = []
    for path in sorted(Path("rtl").glob("otoe_*.v")):
        unit, test = unit_of(path.name)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or "<=" in text:
                continue
            for old, new in OPERATORS:
                if old in text:
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((unit, str(path), number, kind, old, new, test))
                    break
    return rows


def shuf(keys, count, seed):
    # shuf with a seeded byte stream, so that the draw can be repeated
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", "pass:" + seed,
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as handle:
        handle.write(source)
        handle.flush()
        out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + handle.name],
                             input="\n".join(keys).encode(), capture_output=True, check=True)
    return out.stdout.decode().split()


def draw(count, seed):
    existing = table_rows() if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    pool = [row for row in candidates() if (row[1], str(row[2])) not in taken]
    picked = []
    # Keep the table half control, half data
    controls = sum(1 for row in existing if row.split("\t")[4] == "control")
    want_control = max(0, min(count, (len(existing) + count) // 2 - controls))
    for kind, wanted in (("control", want_control), ("data", count - want_control)):
        keys = [str(i) for i, row in enumerate(pool) if row[3] == kind]
        for key in shuf(keys, wanted, seed + kind):
            picked.append(pool[int(key)])
    # Identifiers are never reused, also those of rows that were dropped
    next_id = max([int(row.split("\t")[0][1:]) for row in existing] + [0, RETIRED_MAX]) + 1
    lines = existing[:]
    for unit, path, number, kind, old, new, test in sorted(picked, key=lambda r: (r[1], r[2])):
        text = Path(path).read_text().splitlines()[number - 1].strip()
        mutated = text.replace(old, new, 1)
        lines.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text}\t{mutated}\t{test}")
        next_id += 1
    TABLE.write_text(NOTE + "\n" + HEADER + "\n" + "\n".join(lines) + "\n")


def prune():
    """Drops the rows whose line is gone from the RTL."""
    kept = [NOTE, HEADER]
    for row in table_rows():
        fields = row.split("\t")
        text = [line.strip() for line in Path(fields[2]).read_text().splitlines()]
        if fields[5] in text:
            kept.append(row)
        else:
            print(f"gone {fields[0]}: {fields[2]}")
    TABLE.write_text("\n".join(kept) + "\n")


def apply(row_id, root):
    for row in table_rows():
        fields = row.split("\t")
        if fields[0] != row_id:
            continue
        path = Path(root) / fields[2]
        lines = path.read_text().splitlines(keepends=True)
        matches = [i for i, line in enumerate(lines) if line.strip() == fields[5]]
        if not matches:
            print(f"GONE {row_id}: line no longer in {fields[2]}")
            return 2
        # The nearest match to the drawn line number, in case lines moved
        index = min(matches, key=lambda i: abs(i + 1 - int(fields[3])))
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + fields[6] + "\n"
        path.write_text("".join(lines))
        return 0
    print(f"no row {row_id}")
    return 2


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="orewa")
    sub.add_parser("prune")
    a = sub.add_parser("apply")
    a.add_argument("row")
    a.add_argument("root")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.seed)
        return 0
    if args.cmd == "prune":
        prune()
        return 0
    return apply(args.row, args.root)


if __name__ == "__main__":
    sys.exit(main())
