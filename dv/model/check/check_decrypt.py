#!/usr/bin/env python3
"""Check the XGEM frames that hbl_onu decrypted against cryptography's AES-CTR.

usage: check_decrypt.py DUMP [FRAMES]

Each line of the dump is one decrypted frame as delivered at the port: the
SFC (hex), the header's word position hdr_word (decimal), the key (32 hex
digits), the ciphertext of the payload and the payload delivered, in hex or
"-" when empty. The initial counter block is formed here from the SFC and
hdr_word, and cryptography's CTR mode adds one to it as a 128-bit number for
every later block. FRAMES, when given, is the number of decrypted frames
that the run counted at the port, and the dump must hold exactly that many.
"""

import re
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

SFC_BITS = 51
CTR_SFC_BITS = 50
IFC_BITS = 14
WORD_POSITION_BITS = 16
HALF_BITS = CTR_SFC_BITS + IFC_BITS
KEY_DIGITS = 32
REPORTED = 20

SFC = re.compile(r"[0-9a-fA-F]+")
DECIMAL = re.compile(r"[0-9]+")
KEY = re.compile(r"[0-9a-fA-F]{%d}" % KEY_DIGITS)
PAYLOAD = re.compile(r"-|(?:[0-9a-fA-F]{2})+")


def initial_counter(sfc, hdr_word):
    half = ((sfc & ((1 << CTR_SFC_BITS) - 1)) << IFC_BITS) | (hdr_word >> 2)
    return ((half << HALF_BITS) | half).to_bytes(16, "big")


def payload(field):
    return b"" if field == "-" else bytes.fromhex(field)


def parse(line):
    fields = line.split()
    if len(fields) != 5:
        return None
    sfc, hdr_word, key, cipher, delivered = fields
    if not (SFC.fullmatch(sfc) and DECIMAL.fullmatch(hdr_word) and KEY.fullmatch(key)
            and PAYLOAD.fullmatch(cipher) and PAYLOAD.fullmatch(delivered)):
        return None
    sfc = int(sfc, 16)
    hdr_word = int(hdr_word)
    if sfc >> SFC_BITS or hdr_word >> WORD_POSITION_BITS:
        return None
    return sfc, hdr_word, bytes.fromhex(key), payload(cipher), payload(delivered)


def main(path, expected=None):
    try:
        with open(path) as dump:
            lines = dump.read().splitlines()
    except OSError as error:
        print(f"FAIL check_decrypt: {error}")
        return 1

    failures = 0
    frames = 0
    total = 0
    largest_ifc = 0
    longest = 0

    def report(text):
        nonlocal failures
        failures += 1
        if failures <= REPORTED:
            print(text)

    for number, line in enumerate(lines, 1):
        fields = parse(line)
        if fields is None:
            report(f"line {number}: not parsed: {line[:80]!r}")
            continue
        sfc, hdr_word, key, cipher, delivered = fields
        counter = initial_counter(sfc, hdr_word)
        decryptor = Cipher(algorithms.AES(key), modes.CTR(counter)).decryptor()
        clear = decryptor.update(cipher) + decryptor.finalize()
        frames += 1
        total += len(cipher)
        largest_ifc = max(largest_ifc, hdr_word >> 2)
        longest = max(longest, len(cipher))
        if len(delivered) != len(clear):
            report(f"line {number} (sfc {sfc:x}, hdr_word {hdr_word}): {len(delivered)} bytes "
                   f"delivered, {len(clear)} in the ciphertext")
        elif delivered != clear:
            first = next(p for p in range(len(clear)) if delivered[p] != clear[p])
            report(f"line {number} (sfc {sfc:x}, hdr_word {hdr_word}, counter {counter.hex()}): "
                   f"byte {first} delivered {delivered[first]:02x}, expected {clear[first]:02x}")

    if not lines:
        print(f"FAIL check_decrypt: no frames in {path}")
        return 1
    if expected is not None and frames != expected:
        report(f"{frames} frames in the dump, the run counted {expected} decrypted")
    if failures:
        print(f"FAIL check_decrypt: {failures} failures in {len(lines)} lines")
        return 1
    print(f"PASS check_decrypt {frames} frames, {total} bytes, largest IFC {largest_ifc}, "
          f"longest payload {longest} bytes")
    return 0


if __name__ == "__main__":
    if len(sys.argv) not in (2, 3) or (len(sys.argv) == 3 and not sys.argv[2].isdigit()):
        sys.exit("usage: check_decrypt.py DUMP [FRAMES]")
    sys.exit(main(sys.argv[1], int(sys.argv[2]) if len(sys.argv) == 3 else None))
