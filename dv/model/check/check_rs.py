#!/usr/bin/env python3
"""Compare the model's RS(248,216) encoder and decoder with reedsolo."""

import sys

from reedsolo import ReedSolomonError, RSCodec

CODEC = RSCodec(32, nsize=255, fcr=0, prim=0x11D, generator=2)


def main(path):
    failures = 0
    checked = 0
    with open(path) as vectors:
        for number, line in enumerate(vectors, 1):
            fields = line.split()
            if fields[0] == "E":
                message = bytes.fromhex(fields[1])
                parity = bytes.fromhex(fields[2])
                expected = bytes(CODEC.encode(message))
                if expected != message + parity:
                    print(f"line {number}: encoder parity differs")
                    failures += 1
            else:
                received = bytearray.fromhex(fields[1])
                flagged = fields[2] == "1"
                corrected = int(fields[3])
                decoded = bytes.fromhex(fields[4])
                try:
                    _, full, errata = CODEC.decode(received)
                except ReedSolomonError:
                    if not flagged or decoded != bytes(received):
                        print(f"line {number}: reedsolo fails, model corrected")
                        failures += 1
                else:
                    if flagged or bytes(full) != decoded or len(errata) != corrected:
                        print(f"line {number}: reedsolo corrected {len(errata)}, model flag {int(flagged)} count {corrected}")
                        failures += 1
            checked += 1
    if checked == 0:
        print("no vectors")
        return 1
    print(f"check_rs: {checked} vectors, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
