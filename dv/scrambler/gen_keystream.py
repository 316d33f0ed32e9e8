#!/usr/bin/env python3
"""Write scrambler keystream vectors: python3 gen_keystream.py OUT_DIR SEED.

ks_seeds.hex holds one 58-bit seed a line (k0 in bit 57). ks_w32.hex and
ks_w64.hex hold the keystream of each seed in turn as W-bit words, the
earliest bit in the msb, WORDS_64 64-bit words (twice as many 32-bit words)
a seed. ks_count.hex holds the seed count and WORDS_64.
"""

import os
import sys

import numpy as np

STATE_BITS = 58
TAP = 39
SFC_BITS = 51
WORDS_64 = 640
RANDOM_SEEDS = 5


def keystream(seed, length):
    bits = np.zeros(length, dtype=np.uint8)
    bits[:STATE_BITS] = [(seed >> (STATE_BITS - 1 - i)) & 1 for i in range(STATE_BITS)]
    # k(n) = k(n-39) ^ k(n-58); a block of 39 bits only reads bits before it
    n = STATE_BITS
    while n < length:
        step = min(TAP, length - n)
        bits[n:n + step] = bits[n - TAP:n - TAP + step] ^ bits[n - STATE_BITS:n - STATE_BITS + step]
        n += step
    return bits


def reference(seed, length):
    bits = [(seed >> (STATE_BITS - 1 - i)) & 1 for i in range(STATE_BITS)]
    while len(bits) < length:
        n = len(bits)
        bits.append(bits[n - TAP] ^ bits[n - STATE_BITS])
    return np.array(bits, dtype=np.uint8)


def words(bits, width):
    rows = bits.reshape(-1, width)
    weights = [1 << (width - 1 - i) for i in range(width)]
    return [sum(int(b) * w for b, w in zip(row, weights)) for row in rows]


def frame_seed(sfc):
    return (sfc << 7) | 0x7F


def main():
    out_dir = sys.argv[1]
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 1)

    seeds = [frame_seed(0), frame_seed((1 << SFC_BITS) - 1), frame_seed(0x123456789ABCD),
             (1 << STATE_BITS) - 1, 1]
    for _ in range(RANDOM_SEEDS):
        seeds.append(frame_seed(int(rng.integers(0, 1 << SFC_BITS, dtype=np.uint64))))

    length = WORDS_64 * 64
    streams = [keystream(s, length) for s in seeds]
    assert np.array_equal(streams[2], reference(seeds[2], length))

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "ks_seeds.hex"), "w") as handle:
        for seed in seeds:
            handle.write(f"{seed:015x}\n")
    for width in (32, 64):
        with open(os.path.join(out_dir, f"ks_w{width}.hex"), "w") as handle:
            for bits in streams:
                for word in words(bits, width):
                    handle.write(f"{word:0{width // 4}x}\n")
    with open(os.path.join(out_dir, "ks_count.hex"), "w") as handle:
        handle.write(f"{len(seeds):08x}\n{WORDS_64:08x}\n")
    print(f"{len(seeds)} keystreams of {length} bits in {out_dir}")


if __name__ == "__main__":
    main()
