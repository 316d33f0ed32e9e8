#!/usr/bin/env python3
"""Write RS(248,216) test vectors for tb_rs_decoder.

usage: gen_vectors.py OUTDIR SEED

Files written to OUTDIR, one hex value a line:
  count.hex  number of cases
  clean.hex  encoded codewords, 248 symbols a case
  rx.hex     received codewords, 248 symbols a case
  exp.hex    expected decoder output, 248 symbols a case
  meta.hex   per case {kind, uncorrectable, symbols, bits}, 8 bits each;
             kind 0 must match exactly, kind 1 (more than 16 errors) may
             instead be a miscorrection to a valid codeword
"""

import random
import sys
from pathlib import Path

import galois
import numpy as np
import reedsolo

N = 248
K = 216
NSYM = N - K
T = NSYM // 2
POLY = 0x11D

KIND_EXACT = 0
KIND_OVER_T = 1

GF = galois.GF(2**8, irreducible_poly=POLY, primitive_element=2)

EXP = [0] * 510
LOG = [0] * 256
_value = 1
for _i in range(255):
    EXP[_i] = _value
    LOG[_value] = _i
    _value <<= 1
    if _value & 0x100:
        _value ^= POLY
for _i in range(255, 510):
    EXP[_i] = EXP[_i - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_inv(a):
    return EXP[(255 - LOG[a]) % 255]


def alpha_pow(exponent):
    return EXP[exponent % 255]


def location(position):
    """Locator X of stream position n (symbol 0 is the coefficient of x^247)."""
    return alpha_pow(N - 1 - position)


def syndromes(word):
    result = []
    for i in range(NSYM):
        value = 0
        root = alpha_pow(i)
        for symbol in word:
            value = gf_mul(value, root) ^ symbol
        result.append(value)
    return result


def poly_eval(coefficients, point):
    value = 0
    for coefficient in reversed(coefficients):
        value = gf_mul(value, point) ^ coefficient
    return value


def berlekamp_massey(sequence):
    """Return (locator coefficients, register length) of the shortest LFSR."""
    locator = [1] + [0] * NSYM
    previous = [1] + [0] * NSYM
    length = 0
    shift = 1
    last_discrepancy = 1
    for r, _ in enumerate(sequence):
        discrepancy = sequence[r]
        for i in range(1, length + 1):
            discrepancy ^= gf_mul(locator[i], sequence[r - i])
        if discrepancy == 0:
            shift += 1
            continue
        scale = gf_mul(discrepancy, gf_inv(last_discrepancy))
        updated = list(locator)
        for i in range(NSYM + 1 - shift):
            updated[i + shift] ^= gf_mul(scale, previous[i])
        if 2 * length <= r:
            previous = locator
            length = r + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        locator = updated
    return locator, length


def degree(coefficients):
    nonzero = [i for i, c in enumerate(coefficients) if c]
    return nonzero[-1] if nonzero else 0


def chien_roots(locator):
    return sum(1 for n in range(N) if poly_eval(locator, gf_inv(location(n))) == 0)


class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.codec = reedsolo.RSCodec(NSYM, nsize=255, fcr=0, prim=POLY, generator=2)
        self.cases = []

    def encode(self, message):
        word = list(self.codec.encode(bytes(message)))
        assert len(word) == N
        assert not any(syndromes(word)), "encoder output is not a codeword"
        return word

    def random_message(self):
        return [self.rng.randrange(256) for _ in range(K)]

    def add(self, clean, received, expected, kind, uncorrectable, symbols, bits):
        self.cases.append((clean, received, expected, kind, uncorrectable, symbols, bits))

    def add_errors(self, clean, positions, values=None):
        received = list(clean)
        if values is None:
            values = [self.rng.randrange(1, 256) for _ in positions]
        for position, value in zip(positions, values):
            received[position] ^= value
        count = len(positions)
        if count <= T:
            bits = sum(bin(v).count("1") for v in values)
            decoded = list(self.codec.decode(bytes(received))[1])
            assert decoded == clean, "reedsolo disagrees on a correctable case"
            self.add(clean, received, clean, KIND_EXACT, 0, count, bits)
        else:
            self.add(clean, received, received, KIND_OVER_T, 1, 0, 0)

    def add_random(self, count, message=None):
        clean = self.encode(message if message is not None else self.random_message())
        self.add_errors(clean, self.rng.sample(range(N), count))

    def add_flagged(self, clean, error):
        received = [c ^ e for c, e in zip(clean, error)]
        self.add(clean, received, received, KIND_EXACT, 1, 0, 0)

    def single_syndrome(self):
        """32 errors whose syndromes are S0 = 1 and S1..S31 = 0."""
        while True:
            positions = self.rng.sample(range(N), NSYM)
            matrix = GF([[alpha_pow(LOG[location(n)] * i) for n in positions] for i in range(NSYM)])
            target = GF([1] + [0] * (NSYM - 1))
            values = [int(v) for v in np.linalg.solve(matrix, target)]
            if all(values):
                break
        error = [0] * N
        for position, value in zip(positions, values):
            error[position] = value
        assert syndromes(error) == [1] + [0] * (NSYM - 1)
        locator, length = berlekamp_massey(syndromes(error))
        assert degree(locator) == 0 and length == 1
        return error

    def short_locator(self, target_degree):
        """17 errors whose syndromes give a locator of target_degree with as many
        roots in the codeword, while the register length differs."""
        for _ in range(5000):
            root_positions = self.rng.sample(range(N), target_degree)
            locator = [1]
            for n in root_positions:
                term = location(n)
                product = [0] * (len(locator) + 1)
                for i, c in enumerate(locator):
                    product[i] ^= c
                    product[i + 1] ^= gf_mul(c, term)
                locator = product
            free = [n for n in range(N) if n not in root_positions]
            positions = self.rng.sample(free, T + 1)
            points = [location(n) for n in positions]
            # syndromes obey the locator's recurrence from index T + 1 on
            rows = [[alpha_pow(LOG[x] * j) for x in points] for j in range(T + 1, NSYM)]
            basis = GF(rows).null_space()
            if basis.shape[0] == 0:
                continue
            mix = GF([self.rng.randrange(256) for _ in range(basis.shape[0])])
            weights = [int(v) for v in mix @ basis]
            if not all(weights):
                continue
            error = [0] * N
            for n, x, w in zip(positions, points, weights):
                error[n] = gf_mul(w, gf_inv(poly_eval(locator, gf_inv(x))))
            found, length = berlekamp_massey(syndromes(error))
            found_degree = degree(found)
            if found_degree == target_degree and length != found_degree:
                if chien_roots(found[: T + 1]) == found_degree:
                    return error
        raise RuntimeError("no short-locator pattern found")

    def near_codeword(self, clean):
        """17 errors on the support of a weight-33 codeword, which leave the
        received word 16 symbols from another codeword."""
        generator = [1]
        for i in range(NSYM):
            root = alpha_pow(i)
            product = [0] * (len(generator) + 1)
            for k, c in enumerate(generator):
                product[k + 1] ^= c
                product[k] ^= gf_mul(c, root)
            generator = product
        shift = self.rng.randrange(N - NSYM)
        neighbour = [0] * N
        for k, c in enumerate(generator):
            neighbour[N - 1 - (shift + k)] = c
        assert not any(syndromes(neighbour)) and sum(1 for v in neighbour if v) == NSYM + 1
        support = [n for n in range(N) if neighbour[n]]
        positions = self.rng.sample(support, T + 1)
        self.add_errors(clean, positions, [neighbour[n] for n in positions])

    def build(self):
        rng = self.rng

        # clean codewords and fixed messages
        for _ in range(8):
            self.add_random(0)
        for fill in (0x00, 0xFF):
            for count in (0, 1, 8, 16):
                self.add_random(count, [fill] * K)

        # first and last symbols
        clean = self.encode(self.random_message())
        self.add_errors(clean, [0])
        self.add_errors(clean, [N - 1])
        self.add_errors(clean, [0, N - 1])
        self.add_errors(clean, [0, N - 1] + rng.sample(range(1, N - 1), T - 2))
        self.add_errors(clean, [0, N - 1], [0xFF, 0xFF])

        # 1 to 16 errors, parity included
        for count in range(1, T + 1):
            for _ in range(18):
                self.add_random(count)
        for _ in range(16):
            clean = self.encode(self.random_message())
            self.add_errors(clean, rng.sample(range(K, N), rng.randint(1, T)))

        # 17 to 32 errors
        for count in range(T + 1, NSYM + 1):
            for _ in range(6):
                self.add_random(count)

        # more than 16 errors that reach another codeword
        for _ in range(3):
            self.near_codeword(self.encode(self.random_message()))

        # patterns only the length check flags
        for _ in range(3):
            self.add_flagged(self.encode(self.random_message()), self.single_syndrome())
        for target in (15, 14):
            self.add_flagged(self.encode(self.random_message()), self.short_locator(target))

        rng.shuffle(self.cases)

    def write(self, outdir):
        outdir.mkdir(parents=True, exist_ok=True)
        streams = {"clean": [], "rx": [], "exp": [], "meta": []}
        for clean, received, expected, kind, uncorrectable, symbols, bits in self.cases:
            streams["clean"] += [f"{v:02x}" for v in clean]
            streams["rx"] += [f"{v:02x}" for v in received]
            streams["exp"] += [f"{v:02x}" for v in expected]
            streams["meta"].append(f"{kind:02x}{uncorrectable:02x}{symbols:02x}{bits:02x}")
        for name, lines in streams.items():
            (outdir / f"{name}.hex").write_text("\n".join(lines) + "\n")
        (outdir / "count.hex").write_text(f"{len(self.cases):08x}\n")


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    builder = Builder(int(sys.argv[2]))
    builder.build()
    builder.write(Path(sys.argv[1]))
    print(f"{len(builder.cases)} cases written to {sys.argv[1]}")


if __name__ == "__main__":
    main()
