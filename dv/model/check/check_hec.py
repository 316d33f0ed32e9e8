#!/usr/bin/env python3
"""Compare the model's HEC encoder and decoder with the BCH(63,51) code of galois."""

import sys

import galois
import numpy as np

BCH = galois.BCH(63, 51)
GENERATOR = galois.Poly.Degrees([12, 10, 8, 5, 4, 3, 0])
MASK51 = (1 << 51) - 1


def to_bits(value, count):
    return np.array([(value >> (count - 1 - i)) & 1 for i in range(count)], dtype=int)


def from_bits(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def encode(field):
    codeword = from_bits(BCH.encode(galois.GF2(to_bits(field, 51))))
    parity = bin(codeword).count("1") & 1
    return (codeword << 1) | parity


def decode(structure):
    """Valid when within two bit errors of a codeword, counting the parity bit."""
    received = galois.GF2(to_bits(structure >> 1, 63))
    message, errors = BCH.decode(received, errors=True)
    if errors < 0:
        return False, 0
    field = from_bits(message)
    distance = bin(encode(field) ^ structure).count("1")
    return distance <= 2, field


def main(path):
    if BCH.generator_poly != GENERATOR:
        print("galois BCH(63,51) generator differs from the specified g(x)")
        return 1
    failures = 0
    checked = 0
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            fields = line.split()
            if fields[0] == "E":
                field = int(fields[1], 16)
                structure = int(fields[2], 16)
                if encode(field) != structure:
                    print(f"line {number}: encode {field:013x} gives {encode(field):016x}, model {structure:016x}")
                    failures += 1
            else:
                structure = int(fields[1], 16)
                valid = fields[2] == "1"
                field = int(fields[3], 16)
                expected_valid, expected_field = decode(structure)
                if valid != expected_valid or (valid and field != expected_field):
                    print(f"line {number}: decode {structure:016x} model {int(valid)} {field:013x}")
                    failures += 1
            checked += 1
    if checked == 0:
        print("no vectors")
        return 1
    print(f"check_hec: {checked} vectors, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
