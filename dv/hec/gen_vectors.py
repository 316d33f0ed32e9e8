#!/usr/bin/env python3
"""Write HEC decoder test vectors: python3 gen_vectors.py OUT_DIR SEED.

Each line of hec_vectors.hex is 128 bits: the received 64-bit structure
(unmasked), a 4-bit class, 9 zero bits and the expected 51-bit field.
Class 0 must decode valid to the expected field, class 1 must fail, and
class 2 (four errors) may do either. hec_count.hex holds the line count.
"""

import itertools
import os
import sys

import galois
import numpy as np

FIELD_BITS = 51
CODE_BITS = 64
GENERATOR = 0b1_0101_0011_1001  # x^12 + x^10 + x^8 + x^5 + x^4 + x^3 + 1
SAMPLE_WORDS = 10
TRIPLE_ERRORS = 20_000
QUADRUPLE_ERRORS = 200
LIBRARY_DECODES = 1_000

CLASS_VALID = 0
CLASS_FAIL = 1
CLASS_ANY = 2


def poly_remainder(value, divisor):
    width = divisor.bit_length()
    while value.bit_length() >= width:
        value ^= divisor << (value.bit_length() - width)
    return value


def to_int(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def encode(code, fields):
    bits = np.array([[(f >> (FIELD_BITS - 1 - i)) & 1 for i in range(FIELD_BITS)]
                     for f in fields], dtype=np.uint8)
    codewords = code.encode(galois.GF2(bits)).view(np.ndarray)
    words = []
    for field, row in zip(fields, codewords):
        value = to_int(row)
        check = poly_remainder(field << 12, GENERATOR)
        assert value == (field << 12) | check, "galois codeword differs from g(x) division"
        parity = bin(value).count("1") & 1
        words.append((value << 1) | parity)
    return words


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)

    code = galois.BCH(63, 51)
    expected_poly = galois.Poly.Degrees([12, 10, 8, 5, 4, 3, 0])
    assert code.generator_poly == expected_poly, f"generator is {code.generator_poly}"
    assert code.d == 5

    fields = [0, (1 << FIELD_BITS) - 1, 0x5555555555555 & ((1 << FIELD_BITS) - 1),
              0x2AAAAAAAAAAAA & ((1 << FIELD_BITS) - 1), 1 << (FIELD_BITS - 1), 1]
    while len(fields) < SAMPLE_WORDS:
        fields.append(int(rng.integers(0, 1 << FIELD_BITS, dtype=np.uint64)))
    words = encode(code, fields)

    vectors = []

    # every pattern of up to two errors
    for field, word in zip(fields, words):
        vectors.append((word, CLASS_VALID, field))
        for weight in (1, 2):
            for positions in itertools.combinations(range(CODE_BITS), weight):
                error = sum(1 << p for p in positions)
                vectors.append((word ^ error, CLASS_VALID, field))

    # cross-check a sample of the correctable patterns against the library
    # decoder, which is too slow to take all of them
    picks = rng.choice(len(vectors), size=LIBRARY_DECODES, replace=False)
    received = np.array([[(vectors[k][0] >> (CODE_BITS - 1 - i)) & 1 for i in range(63)]
                         for k in picks], dtype=np.uint8)
    messages = code.decode(galois.GF2(received)).view(np.ndarray)
    for row, k in zip(messages, picks):
        assert to_int(row) == vectors[k][2], "library decoder disagrees on a correctable pattern"

    # sampled three- and four-error patterns on random fields
    for count, weight, kind in ((TRIPLE_ERRORS, 3, CLASS_FAIL),
                                (QUADRUPLE_ERRORS, 4, CLASS_ANY)):
        random_fields = [int(f) for f in rng.integers(0, 1 << FIELD_BITS, size=count,
                                                       dtype=np.uint64)]
        for field, word in zip(random_fields, encode(code, random_fields)):
            positions = rng.choice(CODE_BITS, size=weight, replace=False)
            error = sum(1 << int(p) for p in positions)
            vectors.append((word ^ error, kind, field))

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "hec_vectors.hex"), "w") as handle:
        for word, kind, field in vectors:
            handle.write(f"{(word << 64) | (kind << 60) | field:032x}\n")
    with open(os.path.join(out_dir, "hec_count.hex"), "w") as handle:
        handle.write(f"{len(vectors):08x}\n")
    print(f"{len(vectors)} HEC vectors in {out_dir}")


if __name__ == "__main__":
    main()
