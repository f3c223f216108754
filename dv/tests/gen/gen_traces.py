#!/usr/bin/env python3
"""Write the request traces of dv/tests/cases from fixed seeds.

A trace line is a read "R <line>" or a write "W <line> [<mask1> <mask0>]",
with the line address in hex and the optional byte masks of beats 1 and 0 in
hex (1 writes the byte); a write without masks is a full line. Every address
stays in rows [0, ROWS), the region the tests fill at initialization.
"""

import argparse
import random
from pathlib import Path

ROWS = 64
BANKS = 8
COLS = 4
FULL = (1 << 64) - 1


def line(row, bank, col):
    return (row << 5) | (bank << 2) | col


def read(addr):
    return f"R {addr:06x}"


def write(addr, masks=None):
    if masks is None or masks == (FULL, FULL):
        return f"W {addr:06x}"
    return f"W {addr:06x} {masks[1]:016x} {masks[0]:016x}"


def streaming(rng, count):
    # consecutive line addresses read each row whole and step across the banks
    return [read(i % (ROWS * BANKS * COLS)) for i in range(count)]


def gups(rng, count):
    return [read(rng.randrange(ROWS * BANKS * COLS)) for _ in range(count)]


def spmv(rng, count):
    # A(row r), M(row r' same bank), H(row r) with the triples rotating over the
    # banks, plus gathers and a full-line y write every few triples
    out = []
    rows = list(range(ROWS))
    triple = 0
    y_line = 0
    while len(out) < count:
        bank = (triple * 3) % BANKS
        r, r2 = rng.sample(rows, 2)
        cols = rng.sample(range(COLS), 2)
        out.append(read(line(r, bank, cols[0])))
        out.append(read(line(r2, bank, rng.randrange(COLS))))
        out.append(read(line(r, bank, cols[1])))
        triple += 1
        if triple % 4 == 0:
            out.append(read(rng.randrange(ROWS * BANKS * COLS)))
        if triple % 6 == 0:
            out.append(write(line(ROWS - 1 - (y_line // (BANKS * COLS)) % 8, (y_line // COLS) % BANKS,
                                  y_line % COLS)))
            y_line += 1
    return out[:count]


def field_mask(rng):
    # a particle record of 16 or 32 bytes inside the line, the rest untouched
    size = rng.choice((16, 32))
    start = rng.randrange(0, 128, size)
    bits = ((1 << size) - 1) << start
    return (bits & FULL, bits >> 64)


def particle(rng, count):
    # particles sorted by cell: a read of the record line, then often an update
    # of the same line, masked in most cases; writes make up 44% of the trace
    out = []
    writes = 0
    cell = rng.randrange(ROWS * BANKS * COLS)
    while len(out) < count:
        if rng.random() < 0.3:
            cell = rng.randrange(ROWS * BANKS * COLS)
        else:
            cell = (cell + rng.choice((0, 1, 1, 2, 5))) % (ROWS * BANKS * COLS)
        want_write = writes < 0.44 * (len(out) + 1)
        if want_write:
            masks = None if rng.random() < 0.35 else field_mask(rng)
            if rng.random() < 0.75:
                out.append(read(cell))
            out.append(write(cell, masks))
            writes += 1
        else:
            out.append(read(cell))
    return out[:count]


TRACES = {
    "streaming": (streaming, 4096, 11),
    "gups": (gups, 4096, 12),
    "spmv": (spmv, 3072, 13),
    "particle": (particle, 4000, 14),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent.parent / "cases"))
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, (function, count, seed) in TRACES.items():
        lines = function(random.Random(seed), count)
        writes = sum(1 for text in lines if text.startswith("W"))
        header = f"# {name}: {len(lines)} requests, {writes} writes, rows 0 to {ROWS - 1}, seed {seed}\n"
        (out / f"{name}.trace").write_text(header + "\n".join(lines) + "\n")
        print(f"{name}: {len(lines)} requests, {100.0 * writes / len(lines):.1f}% writes")


if __name__ == "__main__":
    main()
