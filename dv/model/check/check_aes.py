#!/usr/bin/env python3
"""Compare the model's AES-128 counter mode with the cryptography package."""

import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

CTR_SFC_BITS = 50
IFC_BITS = 14


def counter_block(sfc, hdr_word):
    half = (sfc & ((1 << CTR_SFC_BITS) - 1)) << IFC_BITS | (hdr_word >> 2)
    return half.to_bytes(8, "big") * 2


def ctr(key, initial, data):
    cipher = Cipher(algorithms.AES(key), modes.CTR(initial))
    decryptor = cipher.decryptor()
    return decryptor.update(data) + decryptor.finalize()


def payload(text):
    return b"" if text == "-" else bytes.fromhex(text)


def main(path):
    failures = 0
    kinds = {"X": 0, "C": 0}
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            fields = line.split()
            if fields[0] == "X":
                sfc_text, word_text, key_text, sent_text, plain_text = fields[1:]
                initial = counter_block(int(sfc_text, 16), int(word_text))
            elif fields[0] == "C":
                initial_text, key_text, sent_text, plain_text = fields[1:]
                initial = bytes.fromhex(initial_text)
            else:
                print(f"line {number}: unknown kind {fields[0]}")
                failures += 1
                continue
            sent = payload(sent_text)
            plain = payload(plain_text)
            if len(sent) != len(plain) or ctr(bytes.fromhex(key_text), initial, sent) != plain:
                print(f"line {number}: {fields[0]} vector of {len(plain)} bytes differs")
                failures += 1
            kinds[fields[0]] += 1
    if not all(kinds.values()):
        print(f"check_aes: {kinds['X']} XGEM and {kinds['C']} counter vectors, both kinds needed")
        return 1
    print(f"check_aes: {sum(kinds.values())} vectors ({kinds['X']} XGEM frames, "
          f"{kinds['C']} counter blocks), {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
