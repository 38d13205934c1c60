#!/usr/bin/env python3
import itertools
import pathlib
import random
import sys

SEED = 1
DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1

# Random words per case
CLEAN_WORDS = 2000
SINGLE_WORDS = 64
DOUBLE_WORDS = 16
SYNDROME_WORDS = 32
MULTI_PATTERNS = 4000
ENCODE_WORDS = 4000

# Vector kinds, as numbered in the testbench
CLEAN, SINGLE, DOUBLE, POISON, SYNDROME, MULTI = range(6)

# CHECK MATRIX
# Typed in from the tables of the interface specification (section Error correction, Code).
# Codeword bits 0 to 31 hold data bits d0 to d31 and bits 32 to 38 check bits c0 to c6. Bit j of
# a column belongs to row j, and check bit cj has the unit column of row j.
DATA_COLUMNS = [
    0x07, 0x0B, 0x13, 0x23, 0x43, 0x0D, 0x15, 0x25,
    0x45, 0x19, 0x29, 0x49, 0x31, 0x51, 0x0E, 0x16,
    0x26, 0x46, 0x1A, 0x2A, 0x4A, 0x32, 0x52, 0x2C,
    0x4C, 0x34, 0x54, 0x64, 0x38, 0x58, 0x68, 0x70,
]
COLUMNS = DATA_COLUMNS + [1 << row for row in range(CHECK_BITS)]
CHECK_POSITION = [DATA_BITS + row for row in range(CHECK_BITS)]
BIT_OF_SYNDROME = {column: bit for bit, column in enumerate(COLUMNS)}

# Rows as the specification lists them: data mask and weight
ROW_MASKS = [0x0000_3FFF, 0x007F_C01F, 0x0F83_C1E1, 0x719C_4E22, 0xB664_B244, 0xDAA9_1488, 0xED52_2910]
ROW_WEIGHTS = [14, 14, 14, 14, 14, 13, 13]
LEFT_OUT = [(0, 5, 6), (1, 5, 6), (2, 3, 4)]

POISON_CODEWORD = 0x03_0000_0000
POISON_DATA = 0
POISON_SYNDROME = 0x03


def weight(value):
    return bin(value).count("1")


def check_matrix():
    """The properties of the table that the specification states, or that a SECDED code needs."""
    problems = []
    if len(COLUMNS) != CODE_BITS:
        problems.append(f"{len(COLUMNS)} columns, not {CODE_BITS}")
    if len(set(COLUMNS)) != len(COLUMNS):
        problems.append("columns not distinct")
    for bit, column in enumerate(COLUMNS):
        if column == 0 or column >> CHECK_BITS:
            problems.append(f"column {bit} is {column:#x}")
        elif weight(column) % 2 == 0:
            problems.append(f"column {bit} ({column:07b}) has even weight")

    # Data columns: the 3-of-7 triples in order, less the three left out
    triples = [t for t in itertools.combinations(range(CHECK_BITS), 3) if t not in LEFT_OUT]
    rule = [sum(1 << row for row in t) for t in triples]
    if rule != DATA_COLUMNS:
        problems.append("data columns differ from the 3-of-7 rule")

    # Row masks and weights against the columns
    for row in range(CHECK_BITS):
        mask = sum(1 << bit for bit in range(DATA_BITS) if DATA_COLUMNS[bit] >> row & 1)
        if mask != ROW_MASKS[row]:
            problems.append(f"row {row} covers {mask:08x}, listed as {ROW_MASKS[row]:08x}")
        if weight(mask) != ROW_WEIGHTS[row]:
            problems.append(f"row {row} has weight {weight(mask)}, listed as {ROW_WEIGHTS[row]}")

    # Syndromes left uncorrectable: every even nonzero one, the three triples left out, all 21 of
    # weight 5 and 0x7F
    others = [s for s in range(1, 1 << CHECK_BITS) if s not in COLUMNS]
    expected = [s for s in range(1, 1 << CHECK_BITS) if weight(s) % 2 == 0 or weight(s) in (5, 7)]
    expected += [sum(1 << row for row in t) for t in LEFT_OUT]
    if sorted(others) != sorted(expected) or len([s for s in others if weight(s) == 5]) != 21:
        problems.append("uncorrectable syndromes differ from the listed ones")

    # Every single and double error seen
    for first, second in itertools.combinations(COLUMNS, 2):
        if first ^ second == 0 or first ^ second in COLUMNS:
            problems.append(f"columns {first:02x} and {second:02x} give a correctable syndrome")

    # Poison: data 0, two check bits off the codeword of 0
    if POISON_CODEWORD & DATA_MASK != POISON_DATA or weight(POISON_CODEWORD) != 2:
        problems.append("poison codeword is not data 0 with two bits set")
    if syndrome(POISON_CODEWORD) != POISON_SYNDROME or encode(0) != 0:
        problems.append("poison syndrome differs")
    return problems


# ENCODE AND DECODE
def syndrome(codeword):
    result = 0
    for bit in range(CODE_BITS):
        if codeword >> bit & 1:
            result ^= COLUMNS[bit]
    return result


def data_of(codeword):
    return codeword & DATA_MASK


def encode(data):
    """Check bits chosen so that the syndrome of the codeword is zero."""
    codeword = data
    partial = syndrome(codeword)
    for row in range(CHECK_BITS):
        if partial >> row & 1:
            codeword |= 1 << CHECK_POSITION[row]
    return codeword


def encode_by_rows(data):
    """The encoding as the specification words it: cj is the parity of the data under row j."""
    checks = sum((weight(data & ROW_MASKS[row]) & 1) << row for row in range(CHECK_BITS))
    return checks << DATA_BITS | data


def decode(codeword):
    """(data, corrected, uncorrectable, syndrome)"""
    s = syndrome(codeword)
    if s == 0:
        return data_of(codeword), 0, 0, s
    if s in BIT_OF_SYNDROME:
        return data_of(codeword ^ (1 << BIT_OF_SYNDROME[s])), 1, 0, s
    return data_of(codeword), 0, 1, s


# VECTORS
def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    problems = check_matrix()
    if problems:
        sys.exit("check matrix of the specification is inconsistent: " + "; ".join(problems))
    rng = random.Random(SEED)

    def word():
        return rng.getrandbits(DATA_BITS)

    # Encode
    directed = [0, DATA_MASK, 0xAAAAAAAA, 0x55555555]
    directed += [1 << bit for bit in range(DATA_BITS)]
    directed += [DATA_MASK ^ (1 << bit) for bit in range(DATA_BITS)]
    encodes = directed + [word() for _ in range(ENCODE_WORDS)]

    # Decode: (kind, data, error, codeword in)
    decodes = []
    clean = [0, DATA_MASK] + [word() for _ in range(CLEAN_WORDS)]
    for data in clean:
        decodes.append((CLEAN, data, 0))
    for bit in range(CODE_BITS):
        for data in [0, DATA_MASK] + [word() for _ in range(SINGLE_WORDS)]:
            decodes.append((SINGLE, data, 1 << bit))
    for first, second in itertools.combinations(range(CODE_BITS), 2):
        for data in [0, DATA_MASK] + [word() for _ in range(DOUBLE_WORDS)]:
            decodes.append((DOUBLE, data, 1 << first | 1 << second))
    for error in range(1 << CHECK_BITS):
        for _ in range(SYNDROME_WORDS):
            decodes.append((SYNDROME, word(), sum(1 << CHECK_POSITION[row]
                                                  for row in range(CHECK_BITS) if error >> row & 1)))
    for _ in range(MULTI_PATTERNS):
        flips = rng.sample(range(CODE_BITS), rng.randint(3, CODE_BITS))
        decodes.append((MULTI, word(), sum(1 << bit for bit in flips)))

    with open(outdir / "ecc_encode.hex", "w") as out:
        out.write(f"{len(encodes):x}\n")
        for data in encodes:
            if encode(data) != encode_by_rows(data):
                sys.exit(f"model: the encodings of {data:08x} by columns and by rows differ")
            out.write(f"{data:08x} {encode(data):010x}\n")

    counts = [0] * 6
    with open(outdir / "ecc_decode.hex", "w") as out:
        out.write(f"{len(decodes) + 1:x}\n")
        for kind, data, error in decodes:
            codeword = encode(data) ^ error
            expect, corrected, uncorrectable, s = decode(codeword)
            if kind == CLEAN and (expect, corrected, uncorrectable, s) != (data, 0, 0, 0):
                sys.exit(f"model: clean word {data:08x} decodes as {expect:08x} {corrected} {uncorrectable} {s:x}")
            if kind == SINGLE and (expect, corrected, uncorrectable) != (data, 1, 0):
                sys.exit(f"model: single error {error:010x} on {data:08x} not corrected")
            if kind == SINGLE and s != COLUMNS[error.bit_length() - 1]:
                sys.exit(f"model: single error {error:010x} gives syndrome {s:x}")
            if kind == DOUBLE and (corrected, uncorrectable) != (0, 1):
                sys.exit(f"model: double error {error:010x} on {data:08x} not flagged")
            counts[kind] += 1
            out.write(f"{kind:x} {data:08x} {error:010x} {codeword:010x} {expect:08x} "
                      f"{corrected:x} {uncorrectable:x} {s:02x}\n")
        expect, corrected, uncorrectable, s = decode(POISON_CODEWORD)
        if (expect, corrected, uncorrectable) != (POISON_DATA, 0, 1):
            sys.exit("model: the poison codeword of the specification is not uncorrectable")
        counts[POISON] += 1
        out.write(f"{POISON:x} {POISON_DATA:08x} {0:010x} {POISON_CODEWORD:010x} {expect:08x} "
                  f"{corrected:x} {uncorrectable:x} {s:02x}\n")

    print(f"{len(encodes)} encode vectors, decode vectors: {counts[CLEAN]} clean, {counts[SINGLE]} single, "
          f"{counts[DOUBLE]} double, {counts[POISON]} poison, {counts[SYNDROME]} syndrome sweep, "
          f"{counts[MULTI]} multiple")


if __name__ == "__main__":
    main()
