#!/usr/bin/env python3
"""Check the model's framing sublayer fields against field packing done here and the BCH(63,51) code of galois.

Vector lines, all numbers of fields in decimal and structures in hex:
  H bwmap_len ploam_count hlend           HLend, 32 bits
  U onu_id ind header                     upstream XGTC header, 32 bits
  A alloc_id dbru ploamu start grant fwi profile structure
  X pli key_index port_id options lf structure
  S received valid field                  decode of a 32-bit structure
  L received valid field                  decode of a 64-bit structure
"""

import sys

import galois
import numpy as np

# the code's own field, computed in Python, because its JIT build costs 15 s a run
HEC_FIELD = galois.GF(2**6, irreducible_poly="x^6 + x + 1", compile="python-calculate")

BCH = galois.BCH(63, 51, extension_field=HEC_FIELD)
GENERATOR = galois.Poly.Degrees([12, 10, 8, 5, 4, 3, 0])
SHORT_BITS = 19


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


def with_parity(codewords):
    return [(codeword << 1) | (bin(codeword).count("1") & 1) for codeword in codewords]


def encode(fields):
    """Full-length code: 51 data bits, 12 check bits, overall parity."""
    if not fields:
        return []
    return with_parity(from_bits(BCH.encode(galois.GF2(to_bits(fields, 51)))))


def encode_short(fields):
    """The code shortened by 32 bits: galois takes the 19 data bits as a shortened message."""
    if not fields:
        return []
    return with_parity(from_bits(BCH.encode(galois.GF2(to_bits(fields, SHORT_BITS)))))


def decode(structures, width):
    """Valid when within two bit errors of a codeword of the code of that width, counting the parity bit."""
    if not structures:
        return []
    received = galois.GF2(to_bits([structure >> 1 for structure in structures], 63))
    messages, errors = BCH.decode(received, errors=True)
    fields = from_bits(messages)
    # a correction in the shortened bits leaves them set, which the shortened code cannot send
    usable = [count >= 0 and not (width == 32 and field >> SHORT_BITS) for count, field in zip(errors, fields)]
    coder = encode_short if width == 32 else encode
    codewords = iter(coder([field for field, ok in zip(fields, usable) if ok]))
    results = []
    for structure, field, ok in zip(structures, fields, usable):
        if not ok:
            results.append((False, 0))
            continue
        codeword = next(codewords)
        results.append((bin(codeword ^ structure).count("1") <= 2, field))
    return results


def pack(values, widths):
    field = 0
    for value, width in zip(values, widths):
        if value >> width:
            raise ValueError(f"{value} does not fit {width} bits")
        field = (field << width) | value
    return field


LAYOUTS = {
    "H": ([11, 8], 32),
    "U": ([10, 9], 32),
    "A": ([14, 1, 1, 16, 16, 1, 2], 64),
    "X": ([14, 2, 16, 18, 1], 64),
}


def main(path):
    if BCH.generator_poly != GENERATOR:
        print("galois BCH(63,51) generator differs from the specified g(x)")
        return 1
    encodes = {32: [], 64: []}
    decodes = {32: [], 64: []}
    unparsed = 0
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            words = line.split()
            if not words:
                continue
            kind = words[0]
            try:
                if kind in LAYOUTS:
                    widths, size = LAYOUTS[kind]
                    values = [int(word) for word in words[1:-1]]
                    if len(values) != len(widths):
                        raise ValueError("field count")
                    encodes[size].append((number, kind, pack(values, widths), int(words[-1], 16)))
                elif kind in ("S", "L"):
                    size = 32 if kind == "S" else 64
                    decodes[size].append((number, int(words[1], 16), words[2] == "1", int(words[3], 16)))
                else:
                    raise ValueError("kind")
            except (ValueError, IndexError) as error:
                print(f"line {number}: cannot parse ({error}): {line.strip()}")
                unparsed += 1

    failures = 0
    for size, coder in ((32, encode_short), (64, encode)):
        expected = coder([field for _, _, field, _ in encodes[size]])
        for (number, kind, field, structure), wanted in zip(encodes[size], expected):
            if wanted != structure:
                print(f"line {number}: {kind} field {field:x} gives {wanted:x}, model {structure:x}")
                failures += 1
        expected = decode([structure for _, structure, _, _ in decodes[size]], size)
        for (number, structure, valid, field), (wanted_valid, wanted_field) in zip(decodes[size], expected):
            if valid != wanted_valid or (valid and field != wanted_field):
                print(f"line {number}: decode {structure:x} model {int(valid)} {field:x}, galois {int(wanted_valid)}")
                failures += 1

    kinds = {kind: 0 for kind in list(LAYOUTS) + ["S", "L"]}
    for size in (32, 64):
        for _, kind, _, _ in encodes[size]:
            kinds[kind] += 1
    kinds["S"] = len(decodes[32])
    kinds["L"] = len(decodes[64])
    missing = [kind for kind, count in kinds.items() if count == 0]
    if missing:
        print(f"no vectors of kind {' '.join(missing)}")
        return 1
    checked = sum(kinds.values())
    print(f"check_xgtc_hec: {checked} vectors, {failures} failures, {unparsed} unparsed")
    return 1 if failures or unparsed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
