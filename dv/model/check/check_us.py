#!/usr/bin/env python3
"""Check upstream bursts sent by the block against reedsolo and NumPy.

Each B line of the dump holds a burst's seed, FEC flag, length in words and
its payload section as sent, descrambled with the model's keystream. Every
codeword (58 data words or a shorter final one, then 4 parity words) must
carry the RS(248,232) parity that reedsolo computes for its data. Each K line
holds a seed, a bit count and the model's keystream for that seed, which must
match a NumPy x^58 + x^39 + 1 generator.
"""

import sys

import numpy as np
from reedsolo import RSCodec

CODEC = RSCodec(nsym=16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
CODEWORD_BYTES = 58 * 4
PARITY_BYTES = 16


def keystream(seed, count):
    bits = np.zeros(max(count, 58), dtype=np.uint8)
    bits[:58] = [(seed >> (57 - i)) & 1 for i in range(58)]
    for n in range(58, len(bits), 39):
        end = min(n + 39, len(bits))
        bits[n:end] = bits[n - 39 : end - 39] ^ bits[n - 58 : end - 58]
    return bits[:count]


def check_burst(number, seed, fec, length, section):
    where = f"line {number} (seed {seed:015x}, {length} words)"
    codewords = (length + 57) // 58 if fec else 0
    expected = 4 * length + PARITY_BYTES * codewords
    if len(section) != expected:
        print(f"{where}: section of {len(section)} bytes, expected {expected}")
        return 0, 1
    if not fec:
        return 0, 0
    failures = 0
    at = 0
    for index in range(codewords):
        count = min(CODEWORD_BYTES, 4 * length - index * CODEWORD_BYTES)
        data = bytes(section[at : at + count])
        parity = bytes(section[at + count : at + count + PARITY_BYTES])
        wanted = bytes(CODEC.encode(data)[-PARITY_BYTES:])
        if parity != wanted:
            print(f"{where}: codeword {index} of {count} data bytes has parity {parity.hex()}, "
                  f"reedsolo gives {wanted.hex()}")
            failures += 1
        at += count + PARITY_BYTES
    return codewords, failures


def main(path):
    failures = 0
    codewords = 0
    bursts = 0
    seeds = 0
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "K":
                seed, count, text = int(fields[1], 16), int(fields[2]), fields[3]
                wanted = np.packbits(keystream(seed, count)).tobytes().hex()
                if wanted != text:
                    print(f"line {number}: keystream of seed {seed:015x} differs from NumPy")
                    failures += 1
                seeds += 1
            elif fields[0] == "B":
                seed, fec, length = int(fields[1], 16), fields[2] == "1", int(fields[3])
                section = bytes.fromhex(fields[4]) if len(fields) > 4 else b""
                checked, failed = check_burst(number, seed, fec, length, section)
                codewords += checked
                failures += failed
                bursts += 1
    if codewords == 0 or seeds == 0:
        print(f"check_us: nothing to check ({codewords} codewords, {seeds} keystreams)")
        return 1
    print(f"check_us: {bursts} bursts, {codewords} codewords, {seeds} keystreams, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
