#!/usr/bin/env python3
"""Check the reference model's row codec against reedsolo."""

import sys

try:
    import reedsolo
except ImportError:
    sys.exit("model_codec_check: reedsolo is not installed")

SLOTS = 28
DATA_SYMBOLS = 25


def symbols(row):
    return [(row >> (9 * k)) & 0xFF for k in range(SLOTS)]


def single_bits(row):
    return [(row >> (9 * k + 8)) & 1 for k in range(SLOTS)]


def hamming_bits(data):
    # data bits 200..221 go to the non-power-of-two positions 3..27 in order
    bits = [0] * SLOTS
    positions = [p for p in range(1, SLOTS) if p & (p - 1)]
    for j, position in enumerate(positions):
        bits[position] = (data >> (200 + j)) & 1
    for p in range(5):
        parity_position = 1 << p
        bits[parity_position] = 0
        for q in range(1, SLOTS):
            if q != parity_position and q & parity_position:
                bits[parity_position] ^= bits[q]
    bits[0] = 0
    for q in range(1, SLOTS):
        bits[0] ^= bits[q]
    return bits


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: model_codec_check.py VECTORS")
    codec = reedsolo.RSCodec(nsym=3, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    rows = fixes = failures = 0
    with open(sys.argv[1]) as vectors:
        for number, line in enumerate(vectors, 1):
            kind, first, second = line.split()
            first, second = int(first, 16), int(second, 16)
            if kind == "row":
                rows += 1
                data, codeword = first, second
                message = bytes((data >> (8 * k)) & 0xFF for k in range(DATA_SYMBOLS))
                expected = list(codec.encode(message))
                if symbols(codeword) != expected:
                    failures += 1
                    print(f"line {number}: symbols differ from reedsolo")
                if single_bits(codeword) != hamming_bits(data):
                    failures += 1
                    print(f"line {number}: single bits differ from the Hamming rule")
                if codeword >> 252:
                    failures += 1
                    print(f"line {number}: bits 255:252 are not zero")
            elif kind == "fix":
                fixes += 1
                upset, fixed = first, second
                decoded = codec.decode(bytes(symbols(upset)))[1]
                if list(decoded) != symbols(fixed):
                    failures += 1
                    print(f"line {number}: correction differs from reedsolo")
            else:
                failures += 1
                print(f"line {number}: unknown record {kind}")
    if rows == 0 or fixes == 0:
        sys.exit("model_codec_check: no vectors")
    print(f"model_codec_check: {rows} rows, {fixes} corrections, {failures} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
