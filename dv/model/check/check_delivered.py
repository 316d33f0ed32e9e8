#!/usr/bin/env python3
"""Check codewords delivered by the block against reedsolo.

Each line of the dump holds the frame, the codeword index, the uncorrectable
flag and corrected count seen on the port, the received (descrambled) 248
bytes and the 216 delivered bytes. A codeword that reedsolo corrects must be
delivered as corrected with the same count; one it cannot must be flagged and
delivered as received.
"""

import sys

from reedsolo import ReedSolomonError, RSCodec

CODEC = RSCodec(32, nsize=255, fcr=0, prim=0x11D, generator=2)


def main(path):
    failures = 0
    checked = 0
    flagged = 0
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            tag, frame, codeword, uncorrectable, corrected, received, delivered = line.split()
            if tag != "C":
                continue
            received = bytearray.fromhex(received)
            delivered = bytes.fromhex(delivered)
            uncorrectable = uncorrectable == "1"
            corrected = int(corrected)
            where = f"line {number} (frame {frame}, codeword {codeword})"
            try:
                _, full, errata = CODEC.decode(received)
            except ReedSolomonError:
                flagged += 1
                if not uncorrectable or corrected != 0 or delivered != bytes(received[:216]):
                    print(f"{where}: reedsolo cannot correct, the block delivered it as corrected")
                    failures += 1
            else:
                if uncorrectable or corrected != len(errata) or delivered != bytes(full[:216]):
                    print(f"{where}: reedsolo corrects {len(errata)} symbols, the block says "
                          f"uncorrectable {int(uncorrectable)} corrected {corrected}")
                    failures += 1
            checked += 1
    if checked == 0:
        print("check_delivered: no codewords in the dump")
        return 1
    print(f"check_delivered: {checked} codewords ({flagged} uncorrectable), {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
