#!/usr/bin/env python3
"""Writes the cycle figures of the timing chapter (doc/timing.rst) as assembler defines.

The timing programs check their measured counts against these defines, so the expected
values come from the specification's tables: each name below is read from the table row
whose first column starts with the given text, in the given column (2 latency L, 3 occupancy,
1 penalty of the branch table; "at most N" gives N). The rows of the external accesses give
their figures inside a sentence: the form is then a pattern searched in the cell, whose group
is the number (or a number word: "one cycle"), a pair of a pattern and the figure its
sentence states without a number, or a list of such forms for the wordings of a row. A row
that is missing or a cell without the figure fails. With --registers, the BUSTO row of the
registers chapter gives its reset value and its minimum too.

Usage: timing_spec.py doc/timing.rst [--registers doc/registers.rst] -o od_timing_spec.h
"""
import argparse
import re
import sys

# define name, first-column text of the row, column index, form of the cell
NUM = r"^(\d+)$"
FIXED = r"^(\d+), fixed$"
AT_MOST = r"^at most (\d+)$"
FIGURES = [
    ("OD_SPEC_L_LOAD", "load: LB LH LW", 2, NUM),
    ("OD_SPEC_L_MUL", "MUL MULH MULHSU MULHU", 2, NUM),
    ("OD_SPEC_OCC_DIV", "DIV DIVU REM REMU", 3, NUM),
    ("OD_SPEC_L_FADD", "FADD FSUB FMUL", 2, NUM),
    ("OD_SPEC_OCC_FDIV", "FDIV.S FSQRT.S", 3, NUM),
    ("OD_SPEC_L_FDIV", "FDIV.S FSQRT.S", 2, NUM),
    ("OD_SPEC_MISPREDICT", "mispredict: direction", 1, FIXED),
    ("OD_SPEC_LP_SETUP", "LP.SETUP", 1, FIXED),
    ("OD_SPEC_TAKEN", "predicted-taken branch or jump, BTB hit (direction correct)", 1, AT_MOST),
    ("OD_SPEC_TAKEN_STRADDLE", "predicted-taken branch or jump, BTB hit, target a 32-bit", 1,
     AT_MOST),
    # Accesses outside the DTCMs (E1 in cycle t): retirement, next instruction and consumer.
    ("OD_SPEC_PERIPH_RETIRE", "load from the peripheral region", 1,
     r"retires in \*t\* \+ (\d+);"),
    ("OD_SPEC_PERIPH_USE", "load from the peripheral region", 1,
     [r"a consumer of the load is in E1 in \*t\* \+ (\d+) ",
      r"the next instruction and a consumer of the load are in E1 in \*t\* \+ (\d+) "]),
    ("OD_SPEC_PERIPH_B2B", "load from the peripheral region", 1,
     r"back-to-back peripheral loads: (\d+) cycles each"),
    ("OD_SPEC_ITCM_B2B", "load from the ITCM", 1, r"back-to-back ITCM loads (\d+) cycles each"),
    ("OD_SPEC_ITCM_WAIT", "load from the ITCM", 1,
     r"Each cycle the request waits adds (one) cycle"),
    ("OD_SPEC_AXI_LOAD", "load through the AXI master port", 1,
     r"retires in \*t\* \+ (\d+) \+ \*L\*"),
    ("OD_SPEC_AXI_RETIRE_R", "load through the AXI master port", 1,
     r"the load retires in \*r\* \+ (\d+)"),
    ("OD_SPEC_AXI_USE_R", "load through the AXI master port", 1,
     [r"a consumer is in E1 in \*r\* \+ (\d+)\.",
      (r"retires in \*r\* \+ 2, where the next instruction and a consumer are in E1", 2)]),
    ("OD_SPEC_AXI_ERR_FAULT", "load through the AXI master port", 1,
     r"load access fault \(``mcause`` 5, ``mtval`` the address\) in \*r\* \+ (\d+)"),
    ("OD_SPEC_BUSTO_FAULT", "data-read timeout", 1, r"in \*g\* \+ ``BUSTO`` \+ (\d+);"),
    ("OD_SPEC_BUSTO_RESET_T", "data-read timeout", 1,
     r"\(``BUSTO`` reset value ``Cfg.bus_timeout``, (\d+)\)"),
    ("OD_SPEC_STORE_EXT_WAIT", "load after a store outside the DTCMs", 1,
     r"it retires there, so (one) cycle"),
    ("OD_SPEC_PSTORE_PLOAD", "load after a store outside the DTCMs", 1,
     [r"peripheral load's request leaves at the earliest (two) cycles after a peripheral "
      r"store's W cycle", (r"it retires there, so one cycle\);", 1)]),
    ("OD_SPEC_EXT_MISPREDICT", "mispredict of an older branch while an external access", 1,
     r"^(\d+) cycles, as every mispredict"),
    ("OD_SPEC_IRQ_PERIPH_LATE", "interrupt entry or debug halt with an external access", 1,
     r"at most (\d+) cycle later for a peripheral load"),
    ("OD_SPEC_IRQ_AXIDEV_MAX", "interrupt entry or debug halt with an external access", 1,
     r"at most ``BUSTO`` \+ (\d+) cycles after its grant"),
]
# Rows of the registers chapter: (define, first-column text, column, form).
REGISTER_FIGURES = [
    ("OD_SPEC_BUSTO_RESET", "``BUSTO`` ``0x7C4`` (M)", 1, r"^``Cfg.bus_timeout`` \((\d+)\)$"),
    ("OD_SPEC_BUSTO_MIN", "``BUSTO`` ``0x7C4`` (M)", 3, r"a write below (\d+) sets \1"),
]
WORDS = {"one": 1, "two": 2, "three": 3}


def table_rows(text):
    """Rows of every list-table: lists of cell texts (continuation lines joined)."""
    rows = []
    row = None
    for line in text.splitlines():
        m = re.match(r"^   \* - (.*)$", line)
        c = re.match(r"^     - (.*)$", line)
        if m:
            row = [m.group(1).strip()]
            rows.append(row)
        elif c and row is not None:
            row.append(c.group(1).strip())
        elif row is not None and line.startswith("       ") and line.strip():
            row[-1] += " " + line.strip()
        elif not line.strip().startswith(("*", "-")) and not line.startswith("  "):
            row = None
    return rows


def search(form, cell):
    """The figure of cell by form: a pattern whose group is the figure, a (pattern, figure)
    pair (the figure when the pattern is found), or a list of these, tried in order."""
    if isinstance(form, list):
        for alt in form:
            v = search(alt, cell)
            if v is not None:
                return v
        return None
    if isinstance(form, tuple):
        return form[1] if re.search(form[0], cell) else None
    m = re.search(form, cell)
    return m.group(1) if m else None


def figures(rows, table, out):
    """Appends the defines of table, read from rows, to out."""
    for name, first, col, form in table:
        cands = [r for r in rows if r[0].startswith(first) and len(r) > col]
        values = [search(form, r[col]) for r in cands]
        values = [v for v in values if v is not None]
        if not values:
            sys.exit(f"timing_spec.py: no figure for {name} (row '{first}', column {col})")
        value = WORDS.get(values[0], values[0]) if isinstance(values[0], str) else values[0]
        out.append(f"#define {name} {int(value)}")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("rst")
    ap.add_argument("--registers", default="", help="the registers chapter (doc/registers.rst)")
    ap.add_argument("-o", "--output", required=True)
    args = ap.parse_args()
    with open(args.rst, encoding="utf-8") as f:
        rows = table_rows(f.read())
    out = ["/* Generated by dv/scripts/timing_spec.py from the timing"
           + (" and registers chapters" if args.registers else " chapter") + ": do not edit. */"]
    figures(rows, FIGURES, out)
    if args.registers:
        with open(args.registers, encoding="utf-8") as f:
            figures(table_rows(f.read()), REGISTER_FIGURES, out)
    with open(args.output, "w", encoding="utf-8") as f:
        f.write("\n".join(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
