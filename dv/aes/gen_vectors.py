#!/usr/bin/env python3
"""Write the cycle-by-cycle stimulus of tb_aes128: gen_vectors.py OUT_DIR SEED.

aes_cycles.hex holds one line a cycle, {valid (4 bits), key, block, cipher},
byte 0 of each 128-bit value in its most significant bits. A cycle without
valid carries a random key and block that must never come out, and a cipher
of zero. aes_count.hex holds the cycle count and the cycle at which the bench
applies its reset, which falls inside a back-to-back run.

The FIPS-197 known answers of dv/tests/cases come first. The ciphers are
those of the cryptography package, which must agree with the typed answers.
"""

import os
import random
import sys
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases" / "aes128_fips197.txt"
BLOCK_BYTES = 16
MAX_CYCLES = 32_768
BACK_TO_BACK = 1500
GAP_RUNS = ((10, 800), (50, 700), (90, 300))
ISOLATED = 200
RESET_RUN = 400
FINAL_RUN = 1000


def encrypt(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def known_answers():
    answers = []
    for line in CASES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        key, plain, cipher = (bytes.fromhex(field) for field in line.split())
        if encrypt(key, plain) != cipher:
            sys.exit(f"gen_vectors: cryptography disagrees with {CASES.name}: {line}")
        answers.append((key, plain))
    if len(answers) < 2:
        sys.exit(f"gen_vectors: fewer than two known answers in {CASES}")
    return answers


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.valid_count = 0

    def random_bytes(self):
        return self.rng.randbytes(BLOCK_BYTES)

    def launch(self, key=None, block=None):
        key = self.random_bytes() if key is None else key
        block = self.random_bytes() if block is None else block
        self.cycles.append((1, key, block, encrypt(key, block)))
        self.valid_count += 1

    def idle(self, count=1):
        for _ in range(count):
            self.cycles.append((0, self.random_bytes(), self.random_bytes(), bytes(BLOCK_BYTES)))

    def run(self, count, idle_percent=0):
        launched = 0
        while launched < count:
            if self.rng.randrange(100) < idle_percent:
                self.idle(self.rng.randint(1, 3))
            else:
                self.launch()
                launched += 1


def main():
    out_dir = sys.argv[1]
    rng = random.Random(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    answers = known_answers()
    stimulus = Stimulus(rng)

    # known answers back to back, then each one alone
    stimulus.idle(2)
    for key, plain in answers:
        stimulus.launch(key, plain)
    for key, plain in answers:
        stimulus.idle(20)
        stimulus.launch(key, plain)
    stimulus.idle(20)

    # extreme values, and a key held while the block changes and the reverse
    zero = bytes(BLOCK_BYTES)
    ones = bytes([0xFF] * BLOCK_BYTES)
    for key, block in ((zero, zero), (ones, ones), (zero, ones), (ones, zero)):
        stimulus.launch(key, block)
    held = stimulus.random_bytes()
    for _ in range(16):
        stimulus.launch(key=held)
    for _ in range(16):
        stimulus.launch(block=held)

    stimulus.run(BACK_TO_BACK)
    for idle_percent, count in GAP_RUNS:
        stimulus.run(count, idle_percent)

    # the bench resets in the middle of this run, with every stage full
    start = len(stimulus.cycles)
    stimulus.run(RESET_RUN)
    reset_at = start + RESET_RUN // 2

    # blocks alone, the pipeline empty or nearly so between them
    for _ in range(ISOLATED):
        stimulus.launch()
        stimulus.idle(rng.randint(1, 24))

    stimulus.run(FINAL_RUN, 20)
    stimulus.run(FINAL_RUN // 4)

    cycles = stimulus.cycles
    assert len(cycles) <= MAX_CYCLES
    assert all(valid for valid, _, _, _ in cycles[reset_at - 16:reset_at + 16])

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "aes_cycles.hex"), "w") as handle:
        for valid, key, block, cipher in cycles:
            handle.write(f"{valid:x}{key.hex()}{block.hex()}{cipher.hex()}\n")
    with open(os.path.join(out_dir, "aes_count.hex"), "w") as handle:
        handle.write(f"{len(cycles):08x}\n{reset_at:08x}\n")
    print(f"{len(cycles)} cycles, {stimulus.valid_count} blocks, reset at cycle {reset_at}, "
          f"in {out_dir}")


if __name__ == "__main__":
    main()
