#!/usr/bin/env python3
"""Compare the model's HEC encoder and decoder with the BCH(63,51) code of galois."""

import sys

import galois
import numpy as np

# the code's own field, computed in Python, because its JIT build costs 15 s a run
HEC_FIELD = galois.GF(2**6, irreducible_poly="x^6 + x + 1", compile="python-calculate")

BCH = galois.BCH(63, 51, extension_field=HEC_FIELD)
GENERATOR = galois.Poly.Degrees([12, 10, 8, 5, 4, 3, 0])

# galois takes whole arrays, so every vector of a kind is coded in one call
# rather than one call per vector, which costs most of the run in overhead


def to_bits(values, count):
    values = np.array(values, dtype=np.uint64).reshape(-1, 1)
    shifts = np.arange(count - 1, -1, -1, dtype=np.uint64)
    return ((values >> shifts) & np.uint64(1)).astype(int)


def from_bits(rows):
    values = []
    for row in np.asarray(rows, dtype=int):
        value = 0
        for bit in row:
            value = (value << 1) | int(bit)
        values.append(value)
    return values


def encode(fields):
    if not fields:
        return []
    codewords = from_bits(BCH.encode(galois.GF2(to_bits(fields, 51))))
    return [(codeword << 1) | (bin(codeword).count("1") & 1) for codeword in codewords]


def decode(structures):
    """Valid when within two bit errors of a codeword, counting the parity bit."""
    if not structures:
        return []
    received = galois.GF2(to_bits([structure >> 1 for structure in structures], 63))
    messages, errors = BCH.decode(received, errors=True)
    fields = from_bits(messages)
    reencoded = encode(fields)
    results = []
    for structure, count, field, codeword in zip(structures, errors, fields, reencoded):
        if count < 0:
            results.append((False, 0))
        else:
            results.append((bin(codeword ^ structure).count("1") <= 2, field))
    return results


def main(path):
    if BCH.generator_poly != GENERATOR:
        print("galois BCH(63,51) generator differs from the specified g(x)")
        return 1
    encodes = []
    decodes = []
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            fields = line.split()
            if fields[0] == "E":
                encodes.append((number, int(fields[1], 16), int(fields[2], 16)))
            else:
                decodes.append((number, int(fields[1], 16), fields[2] == "1", int(fields[3], 16)))

    failures = 0
    expected = encode([field for _, field, _ in encodes])
    for (number, field, structure), wanted in zip(encodes, expected):
        if wanted != structure:
            print(f"line {number}: encode {field:013x} gives {wanted:016x}, model {structure:016x}")
            failures += 1

    expected = decode([structure for _, structure, _, _ in decodes])
    for (number, structure, valid, field), (expected_valid, expected_field) in zip(decodes, expected):
        if valid != expected_valid or (valid and field != expected_field):
            print(f"line {number}: decode {structure:016x} model {int(valid)} {field:013x}")
            failures += 1

    checked = len(encodes) + len(decodes)
    if checked == 0:
        print("no vectors")
        return 1
    print(f"check_hec: {checked} vectors, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
