#!/usr/bin/env python3
"""Write the request traces of the top-level tests from fixed seeds.

A trace line is a read "R <line>" or a write "W <line> [<mask1> <mask0>]",
with the line address in hex and the optional byte masks of beats 1 and 0 in
hex (1 writes the byte); a write without masks is a full line. A line "C <n>"
starts the stream of channel n, and a trace without such lines sends one
stream to every channel.

The committed traces of dv/tests/cases stay in rows [0, ROWS), the region the
tests fill at initialization. The gups trace reads the whole array with a
stream for each channel. It takes about 4 MB, so it is not committed, and the
tests that use it write it into their own output folder first.
"""

import argparse
import random
from pathlib import Path

ROWS = 64
ARRAY_ROWS = 65536
BANKS = 8
COLS = 4
CHANNELS = 8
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
    # uniform over every row, bank and column, a stream of its own per channel
    out = []
    for channel in range(CHANNELS):
        out.append(f"C {channel}")
        out += [read(rng.randrange(ARRAY_ROWS * BANKS * COLS)) for _ in range(count)]
    return out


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


# name: function, requests (per channel for gups), seed, rows
TRACES = {
    "streaming": (streaming, 4096, 11, ROWS),
    "gups": (gups, 57344, 12, ARRAY_ROWS),
    "spmv": (spmv, 3072, 13, ROWS),
    "particle": (particle, 4000, 14, ROWS),
}
COMMITTED = ["streaming", "spmv", "particle"]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent.parent / "cases"))
    parser.add_argument("--seed", type=int, help="draw the traces from this seed instead of their own")
    parser.add_argument("names", nargs="*", metavar="name", help=f"traces to write, from {', '.join(TRACES)}; "
                        f"without names the committed ones ({', '.join(COMMITTED)})")
    args = parser.parse_args()
    unknown = [name for name in args.names if name not in TRACES]
    if unknown:
        parser.error(f"no trace named {', '.join(unknown)}")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name in args.names or COMMITTED:
        function, count, seed, rows = TRACES[name]
        option = ""
        if args.seed is not None:
            seed = args.seed
            option = f"--seed {seed} "
        lines = function(random.Random(seed), count)
        requests = sum(1 for text in lines if text[0] in "RW")
        writes = sum(1 for text in lines if text.startswith("W"))
        streams = sum(1 for text in lines if text.startswith("C"))
        shape = f"{streams} streams of {requests // streams}" if streams else f"{requests}"
        header = (f"# {name}: {shape} requests, {writes} writes, rows 0 to {rows - 1}, seed {seed}\n"
                  f"# written by python3 dv/tests/gen/gen_traces.py {option}{name}\n")
        (out / f"{name}.trace").write_text(header + "\n".join(lines) + "\n")
        print(f"{name}: {shape} requests, {100.0 * writes / requests:.1f}% writes")


if __name__ == "__main__":
    main()
