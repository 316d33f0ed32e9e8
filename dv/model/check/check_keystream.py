#!/usr/bin/env python3
"""Compare the model's x^58 + x^39 + 1 keystream with a NumPy one."""

import sys

import numpy as np

FRAME_SCRAMBLED_BITS = 627 * 248 * 8


def keystream(sfc, count):
    bits = np.zeros(count, dtype=np.uint8)
    bits[:51] = [(sfc >> (50 - i)) & 1 for i in range(51)]
    bits[51:58] = 1
    # blocks of 39 bits depend only on earlier bits
    for n in range(58, count, 39):
        end = min(n + 39, count)
        bits[n:end] = bits[n - 39 : end - 39] ^ bits[n - 58 : end - 58]
    return bits


def main(path):
    failures = 0
    checked = 0
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            sfc_text, head, tail = line.split()
            sfc = int(sfc_text, 16)
            bits = keystream(sfc, FRAME_SCRAMBLED_BITS)
            expected_head = "".join(map(str, bits[: len(head)]))
            expected_tail = np.packbits(bits)[-16:].tobytes().hex()
            if expected_head != head or expected_tail != tail:
                print(f"line {number}: keystream for SFC {sfc:013x} differs")
                failures += 1
            checked += 1
    if checked == 0:
        print("no vectors")
        return 1
    print(f"check_keystream: {checked} vectors, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
