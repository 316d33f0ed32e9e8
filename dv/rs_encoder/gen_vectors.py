#!/usr/bin/env python3
"""Write upstream RS(248,232) parity vectors for tb_rs_encoder.

usage: gen_vectors.py OUTDIR SEED

Files written to OUTDIR, one hex value a line:
  count.hex   number of cases
  length.hex  data bytes of each case
  data.hex    data bytes of every case in turn
  parity.hex  expected parity of each case, the first byte sent leftmost
"""

import random
import sys
from pathlib import Path

import reedsolo

K = 232
NSYM = 16
POLY = 0x11D
STEP = 4
FULL_CASES = 48
SHORT_ROUNDS = 2


def build(seed):
    rng = random.Random(seed)
    codec = reedsolo.RSCodec(NSYM, nsize=255, fcr=0, prim=POLY, generator=2)

    messages = [bytes(rng.randrange(256) for _ in range(K)) for _ in range(FULL_CASES)]
    messages += [bytes([0x00] * K), bytes([0xFF] * K)]
    for _ in range(SHORT_ROUNDS):
        for length in range(STEP, K, STEP):
            messages.append(bytes(rng.randrange(256) for _ in range(length)))
    rng.shuffle(messages)

    cases = []
    for message in messages:
        word = bytes(codec.encode(message))
        assert len(word) == len(message) + NSYM and word[: len(message)] == message
        assert codec.check(word)[0], "reedsolo output is not a codeword"
        cases.append((message, word[len(message) :]))
    return cases


def write(outdir, cases):
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / "count.hex").write_text(f"{len(cases):08x}\n")
    (outdir / "length.hex").write_text("".join(f"{len(m):08x}\n" for m, _ in cases))
    (outdir / "data.hex").write_text("".join(f"{b:02x}\n" for m, _ in cases for b in m))
    (outdir / "parity.hex").write_text("".join(p.hex() + "\n" for _, p in cases))


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    cases = build(int(sys.argv[2]))
    write(Path(sys.argv[1]), cases)
    print(f"{len(cases)} cases written to {sys.argv[1]}")


if __name__ == "__main__":
    main()
