#!/usr/bin/env python3
"""Cross-check of the table row codec vectors against reedsolo and galois."""

import sys
from pathlib import Path

import numpy as np

try:
    import galois
    import reedsolo
except ImportError as error:
    sys.exit(f"FAIL codec_check: {error}. Install with: python3 -m pip install reedsolo galois")

SLOTS = 28
DATA_SYMBOLS = 25
CHECK_SYMBOLS = 3
ROW_BITS = 256
PAYLOAD_BITS = 9 * SLOTS
HAM_POSITIONS = [p for p in range(3, SLOTS) if p & (p - 1)]
DATA_BITS = 8 * DATA_SYMBOLS + len(HAM_POSITIONS)
GALOIS_SAMPLE = 500

GF = galois.GF(2**8, irreducible_poly=0x11D)
RS_GALOIS = galois.ReedSolomon(255, 255 - CHECK_SYMBOLS, field=GF, c=0)
RS_REEDSOLO = reedsolo.RSCodec(nsym=3, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)


def bits_of(texts, width):
    """Hex strings, most significant digit first, to an array of bits, bit 0 first."""
    digits = (width + 3) // 4
    padded = "".join(text.rjust(digits + digits % 2, "0") for text in texts)
    raw = np.frombuffer(bytes.fromhex(padded), dtype=np.uint8).reshape(len(texts), -1)
    return np.unpackbits(raw[:, ::-1], axis=1, bitorder="little")[:, :width]


def symbols_of(rows):
    slots = rows[:, :PAYLOAD_BITS].reshape(len(rows), SLOTS, 9).astype(np.int64)
    return slots[:, :, :8] @ (1 << np.arange(8))


def singles_of(rows):
    return rows[:, :PAYLOAD_BITS].reshape(len(rows), SLOTS, 9)[:, :, 8]


def data_of(symbols, singles):
    data = np.zeros((len(symbols), DATA_BITS), dtype=np.uint8)
    for k in range(DATA_SYMBOLS):
        data[:, 8 * k:8 * k + 8] = (symbols[:, k:k + 1] >> np.arange(8)) & 1
    for j, position in enumerate(HAM_POSITIONS):
        data[:, 8 * DATA_SYMBOLS + j] = singles[:, position]
    return data


def hamming_bits(data):
    """Extended Hamming over the single bits, written from the code definition."""
    single = np.zeros((len(data), SLOTS), dtype=np.uint8)
    for j, position in enumerate(HAM_POSITIONS):
        single[:, position] = data[:, 8 * DATA_SYMBOLS + j]
    parity = 0
    while (1 << parity) < SLOTS:
        for position in range(1, SLOTS):
            if position >> parity & 1 and position != 1 << parity:
                single[:, 1 << parity] ^= single[:, position]
        parity += 1
    single[:, 0] = single[:, 1:].sum(axis=1) & 1
    return single


def reedsolo_rows(data):
    symbols = data[:, :8 * DATA_SYMBOLS].reshape(len(data), DATA_SYMBOLS, 8).astype(np.int64) @ (1 << np.arange(8))
    return np.array([list(RS_REEDSOLO.encode(bytes(int(v) for v in row))) for row in symbols], dtype=np.int64)


def read_columns(path):
    rows = [line.split() for line in path.read_text().split("\n") if line]
    return list(zip(*rows)) if rows else []


def check_encoder(path, failures):
    columns = read_columns(path)
    if not columns:
        return 0
    data = bits_of(columns[0], DATA_BITS)
    rows = bits_of(columns[1], ROW_BITS)
    for i in np.flatnonzero((symbols_of(rows) != reedsolo_rows(data)).any(axis=1)):
        failures.append(f"encoder symbols differ from reedsolo for data {columns[0][i]}")
    for i in np.flatnonzero((singles_of(rows) != hamming_bits(data)).any(axis=1)):
        failures.append(f"encoder Hamming bits differ for data {columns[0][i]}")
    for i in np.flatnonzero(rows[:, PAYLOAD_BITS:].any(axis=1)):
        failures.append(f"encoder pad bits set for data {columns[0][i]}")
    return len(data)


def check_update(path, failures):
    columns = read_columns(path)
    if not columns:
        return 0
    old = bits_of(columns[0], DATA_BITS)
    new = bits_of(columns[1], DATA_BITS)
    strobe = np.array([int(text, 16) for text in columns[2]], dtype=np.int64)
    lanes = (strobe[:, None] >> (np.arange(DATA_BITS) // 8)) & 1
    merged = np.where(lanes == 1, new, old).astype(np.uint8)
    rows = bits_of(columns[3], ROW_BITS)
    wrong = ((symbols_of(rows) != reedsolo_rows(merged)).any(axis=1)
             | (singles_of(rows) != hamming_bits(merged)).any(axis=1)
             | rows[:, PAYLOAD_BITS:].any(axis=1))
    for i in np.flatnonzero(wrong):
        failures.append(f"update differs from a full encode, strobe {columns[2][i]}")
    return len(old)


def check_decoder(path, failures):
    columns = read_columns(path)
    if not columns:
        failures.append("no decoder vectors")
        return 0, {}
    category = columns[0]
    count = len(category)
    codeword = bits_of(columns[1], ROW_BITS)
    error = bits_of(columns[2], ROW_BITS)
    out_row = bits_of(columns[3], ROW_BITS)
    out_data = bits_of(columns[4], DATA_BITS)
    corrected = np.array(columns[5], dtype=int).astype(bool)
    uncorrectable = np.array(columns[6], dtype=int).astype(bool)
    raw = codeword ^ error

    raw_symbols = symbols_of(raw)
    raw_singles = singles_of(raw)

    # Syndromes in galois arithmetic: S_j = sum c_k alpha^(j (27 - k))
    alpha = GF.primitive_element
    powers = GF([[int(alpha ** (j * (SLOTS - 1 - k))) for k in range(SLOTS)] for j in range(CHECK_SYMBOLS)])
    syndromes = GF(raw_symbols) @ powers.T
    s0, s1, s2 = (np.array(syndromes[:, j], dtype=np.int64) for j in range(CHECK_SYMBOLS))
    nonzero = (s0 != 0) | (s1 != 0) | (s2 != 0)
    all_nonzero = (s0 != 0) & (s1 != 0) & (s2 != 0)
    progression = np.array(GF(s1) * GF(s1) == GF(s0) * GF(s2))
    log_s0 = np.where(s0 != 0, np.array(GF(np.where(s0 != 0, s0, 1)).log()), 0)
    log_s1 = np.where(s1 != 0, np.array(GF(np.where(s1 != 0, s1, 1)).log()), 0)
    locator = (log_s1 - log_s0) % 255
    rs_fix = nonzero & all_nonzero & progression & (locator <= SLOTS - 1)
    rs_fail = nonzero & ~rs_fix

    # Hamming syndrome
    weights = np.arange(SLOTS)
    ham_syndrome = np.bitwise_xor.reduce(np.where(raw_singles[:, 1:] == 1, weights[1:], 0), axis=1)
    ham_parity = raw_singles.sum(axis=1) & 1
    ham_fix = (ham_parity == 1) & (ham_syndrome < SLOTS)
    ham_fail = np.where(ham_parity == 1, ~ham_fix, ham_syndrome != 0)

    expect_ue = rs_fail | ham_fail
    expect_corrected = (rs_fix | ham_fix) & ~expect_ue

    # Bounded-distance decode of the shortened RS(255, 252) by galois. It costs a few
    # milliseconds a row, so it runs on the first GALOIS_SAMPLE rows of each category and
    # the syndrome rule above covers every row.
    names = np.array(category)
    sample = np.concatenate([np.flatnonzero(names == name)[:GALOIS_SAMPLE] for name in sorted(set(category))])
    decoded_sample, errors_sample = RS_GALOIS.decode(GF(raw_symbols[sample]), output="codeword", errors=True)
    galois_checked = np.zeros(count, dtype=bool)
    galois_checked[sample] = True
    decoded = raw_symbols.copy()
    decoded[sample] = np.array(decoded_sample, dtype=np.int64)
    galois_errors = np.zeros(count, dtype=np.int64)
    galois_errors[sample] = np.array(errors_sample)
    galois_fix = galois_errors == 1
    galois_fail = galois_errors < 0

    # Rule-corrected symbols for every row
    rule_symbols = raw_symbols.copy()
    fix_index = np.flatnonzero(rs_fix)
    rule_symbols[fix_index, SLOTS - 1 - locator[fix_index]] ^= s0[fix_index]

    # Expected corrected rows
    singles = raw_singles.copy()
    fix_rows = np.flatnonzero(ham_fix)
    singles[fix_rows, ham_syndrome[fix_rows]] ^= 1
    symbols = rule_symbols
    out_symbols = symbols_of(out_row)
    out_singles = singles_of(out_row)
    expected_data = data_of(symbols, singles)

    for i in range(count):
        tag = f"{category[i]} vector {i}"
        if galois_checked[i]:
            if rs_fix[i] != galois_fix[i] or rs_fail[i] != galois_fail[i]:
                failures.append(f"{tag}: syndrome rule and galois disagree on the RS part")
            elif not np.array_equal(decoded[i], rule_symbols[i]) and not rs_fail[i]:
                failures.append(f"{tag}: galois corrects a different symbol")
        if corrected[i] != expect_corrected[i] or uncorrectable[i] != expect_ue[i]:
            failures.append(f"{tag}: flags c={int(corrected[i])} u={int(uncorrectable[i])}, "
                            f"expected c={int(expect_corrected[i])} u={int(expect_ue[i])}")
            continue
        if uncorrectable[i]:
            continue
        if not np.array_equal(out_symbols[i], symbols[i]) or not np.array_equal(out_singles[i], singles[i]):
            failures.append(f"{tag}: corrected row differs from the expected correction")
        if out_row[i][PAYLOAD_BITS:].any():
            failures.append(f"{tag}: pad bits set in the corrected row")
        if not np.array_equal(out_data[i], expected_data[i]):
            failures.append(f"{tag}: corrected data differs")

    # What each kind of upset must give
    must_recover = {"clean", "single", "double", "symbol", "symbol_single"}
    summary = {}
    for i in range(count):
        name = category[i]
        entry = summary.setdefault(name, [0, 0, 0])
        entry[0] += 1
        recovered = (not uncorrectable[i]
                     and np.array_equal(out_row[i][:PAYLOAD_BITS], codeword[i][:PAYLOAD_BITS]))
        if name in must_recover and not recovered:
            failures.append(f"{name} vector {i}: written row not recovered")
        if name == "two_symbol" and not uncorrectable[i]:
            failures.append(f"two_symbol vector {i}: not flagged")
        entry[1] += int(uncorrectable[i])
        entry[2] += int(not uncorrectable[i] and not recovered)
    return count, summary


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build/codec")
    failures = []
    paths = {name: build / f"{name}_vectors.txt" for name in ("enc", "dec", "upd")}
    for path in paths.values():
        if not path.is_file():
            sys.exit(f"FAIL codec_check: {path} missing, run the codec unit test first")
    encodes = check_encoder(paths["enc"], failures)
    updates = check_update(paths["upd"], failures)
    decodes, summary = check_decoder(paths["dec"], failures)
    print(f"encoder vectors {encodes} (reedsolo), update vectors {updates} (reedsolo), "
          f"decoder vectors {decodes} (galois syndromes, galois RS decode on up to {GALOIS_SAMPLE} a category)")
    print(f"{'category':14} {'rows':>8} {'ue':>8} {'silent':>8}")
    for name, (rows, ue, silent) in sorted(summary.items()):
        print(f"{name:14} {rows:8} {ue:8} {silent:8}")
    if encodes == 0 or updates == 0 or decodes == 0:
        failures.append("a vector file is empty")
    for failure in failures[:30]:
        print("FAIL", failure)
    if failures:
        print(f"FAIL codec_check: {len(failures)} failures")
        return 1
    print("PASS codec_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
