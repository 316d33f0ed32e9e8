#!/usr/bin/env python3
"""Check the model's DBRu CRC-8 against polynomial division by galois.

Vector lines: C occupancy crc, the 24-bit occupancy in decimal and the
model's CRC in hex. The CRC is the remainder of the occupancy's 24 bits,
followed by eight zero bits, divided by x^8 + x^2 + x + 1.
"""

import sys

import galois

GENERATOR = galois.Poly.Degrees([8, 2, 1, 0])
OCCUPANCY_BITS = 24


def crc8(occupancy):
    message = galois.Poly.Int(occupancy) if occupancy else galois.Poly.Zero()
    remainder = (message * galois.Poly.Degrees([8])) % GENERATOR
    return int(remainder)


def main(path):
    failures = 0
    unparsed = 0
    checked = 0
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] != "C" or len(words) != 3:
                    raise ValueError("layout")
                occupancy, crc = int(words[1]), int(words[2], 16)
                if occupancy >> OCCUPANCY_BITS or crc >> 8:
                    raise ValueError("width")
            except ValueError as error:
                print(f"line {number}: cannot parse ({error}): {line.strip()}")
                unparsed += 1
                continue
            wanted = crc8(occupancy)
            checked += 1
            if wanted != crc:
                print(f"line {number}: occupancy {occupancy:06x} gives {wanted:02x}, model {crc:02x}")
                failures += 1
    if checked == 0:
        print("no CRC vectors")
        return 1
    print(f"check_xgtc_crc: {checked} vectors, {failures} failures, {unparsed} unparsed")
    return 1 if failures or unparsed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
