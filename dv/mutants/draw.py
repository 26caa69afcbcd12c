#!/usr/bin/env python3
"""Draw mutant lines once with shuf and pick each fault from a fixed operator list.

Usage: draw.py SEED TOTAL TABLE [UNIT ...]
Appends rows to TABLE until TOTAL stand in the drawn units, half control and half data,
never touching existing rows. The units are folders of rtl/ and default to those of the
CABAC block. shuf's random source is a SHA-256 chain of the SEED text, so a draw can be
repeated.
"""
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNITS = ["job", "err", "bits", "arith", "ctx", "avc", "hevc", "nbr", "common"]

# the package holds only types and constants, and the top level is owned by no unit test
NOT_DRAWN = {"slp_rdo_pkg.sv", "slp_rdo.sv"}

# the unit test that owns each file, by file name prefix
TESTS = [
    ("slp_axi", "unit-axi"),
    ("slp_job", "unit-job"),
    ("slp_err", "unit-job"),
    ("slp_port", "unit-port"),
    ("slp_arith", "unit-arith"),
    ("slp_bits", "unit-bits"),
    ("slp_ctx", "unit-ctx"),
    ("slp_avc", "unit-avc"),
    ("slp_hevc", "unit-hevc"),
    ("slp_nbr", "unit-nbr"),
    ("slp_fifo", "unit-axi"),
    ("slp_ram_2p", "unit-axi"),
    ("slp_ram_1p", "unit-nbr"),
    ("slp_rst_sync", "unit-job"),
    ("slp_rdo_cost", "unit-rdo_cost"),
    ("slp_rdo_store", "unit-rdo_cost"),
    ("slp_rdo_port", "unit-rdo_port"),
    ("slp_rdo_pick", "unit-rdo_pick"),
    ("slp_rdo_mem", "unit-rdo_mem"),
    ("slp_rdo_regs", "unit-rdo_regs"),
]


def test_of(path):
    return next(test for prefix, test in TESTS if Path(path).name.startswith(prefix))

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    ("~", ""),
]

CONTROL = re.compile(r"valid|ready|state|start|end|abort|busy|idle|pending|drop|done|last|full|empty|count")
SKIP = re.compile(r"^\s*(//|`|import|input|output|localparam|parameter|typedef|module|endmodule|assert|\w+\s*:\s*assert)")


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            if path.name in NOT_DRAWN:
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text) or "SLP_ASSERT" in text or "$" in text:
                    continue
                op = next((o for o in OPERATORS if o[0] in text), None)
                if op is None:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((kind, unit, str(path), number, text, op))
    return rows


def shuffled(items, seed):
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    block = seed.encode()
    with tempfile.NamedTemporaryFile() as source:
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        out = subprocess.run(["shuf", f"--random-source={source.name}"],
                             input=lines, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    seed, total, table = sys.argv[1], int(sys.argv[2]), Path(sys.argv[3])
    units = sys.argv[4:] or UNITS
    existing = table.read_text().splitlines() if table.exists() else []
    rows_all = [r.split("\t") for r in existing[1:]]
    standing = [r for r in rows_all if Path(r[1]).parent.name in units]
    taken = {(r[1], r[2]) for r in rows_all}
    rows = [r for r in candidates(units) if (r[2], str(r[3])) not in taken]
    picked = []
    for kind in ("control", "data"):
        missing = total // 2 - sum(r[3] == kind for r in standing)
        pool = shuffled([r for r in rows if r[0] == kind], seed + kind)
        picked += pool[: max(missing, 0)]
    out = existing or ["id\tfile\tline\tkind\told\tnew\ttest"]

    # new rows are numbered after the last standing one
    next_id = max((int(r[0][1:]) for r in rows_all), default=0) + 1
    for kind, unit, path, number, text, (old, new) in picked:
        mutated = text.replace(old, new, 1)
        out.append(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t{test_of(path)}")
        next_id += 1
    table.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
