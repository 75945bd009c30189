#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : CRC and Reed-Solomon flit vectors
# =============================================================================
"""Writes the FEC and CRC vector file for the testbenches.

Clean flits are encoded with zlib and reedsolo, errors are injected per
interleave, and the expected verdict is taken from reedsolo's decoder. Every
codeword is also decoded by a small local GF(2^8) implementation of the
syndrome rule of the interface specification (section CRC and FEC), and the
script exits non-zero when the two disagree.

Record format, one per line:
  id kind nerr0 nerr1 nerr2 tx_flit rx_flit good corr uncorr crc_fail out_flit
Flits are 512 hex digits with byte 255 first.
"""

import argparse
import pathlib
import random
import sys
import zlib

try:
    import reedsolo
except ImportError:
    sys.exit("gen_vectors.py: reedsolo is not installed (pip install reedsolo)")

# =============================================================================
# Flit layout
# =============================================================================

FLIT_BYTES     = 256
CRC_START      = 246
CHECK_START    = 250
INTERLEAVES    = 3
CHECK_SYMBOLS  = 2
DEFAULT_SEED   = 1
DEFAULT_OUT    = "dv/tests/cases/fec_vectors.txt"

CODEC = reedsolo.RSCodec(nsym=CHECK_SYMBOLS, nsize=255, fcr=0, prim=0x11D,
                         generator=2, c_exp=8)


def codeword_index(interleave):
    return list(range(interleave, FLIT_BYTES, INTERLEAVES))


# =============================================================================
# Local GF(2^8) reference
# =============================================================================

GF_EXP = [0] * 512
GF_LOG = [0] * 256


def gf_init():
    value = 1
    for power in range(255):
        GF_EXP[power] = value
        GF_LOG[value] = power
        value <<= 1
        if value & 0x100:
            value ^= 0x11D
    for power in range(255, 512):
        GF_EXP[power] = GF_EXP[power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


def local_syndromes(symbols):
    s0 = 0
    s1 = 0
    for symbol in symbols:
        s0 ^= symbol
        s1 = gf_mul(s1, 2) ^ symbol
    return s0, s1


def local_check_bytes(message):
    """Remainder of m(x) x^2 divided by g(x) = x^2 + g1 x + g0."""
    g1 = 1 ^ 2
    g0 = gf_mul(1, 2)
    r1 = 0
    r0 = 0
    for symbol in message:
        feedback = symbol ^ r1
        r1 = r0 ^ gf_mul(feedback, g1)
        r0 = gf_mul(feedback, g0)
    return [r1, r0]


def local_decode(symbols):
    """Returns (status, corrected) with status clean, corrected or uncorr."""
    s0, s1 = local_syndromes(symbols)
    if s0 == 0 and s1 == 0:
        return "clean", list(symbols)
    if s0 == 0 or s1 == 0:
        return "uncorr", list(symbols)
    degree = (GF_LOG[s1] - GF_LOG[s0]) % 255
    if degree >= len(symbols):
        return "uncorr", list(symbols)
    corrected = list(symbols)
    corrected[len(symbols) - 1 - degree] ^= s0
    return "corrected", corrected


# =============================================================================
# reedsolo reference
# =============================================================================

def rs_decode(symbols):
    try:
        _, full, errata = CODEC.decode(bytearray(symbols))
    except reedsolo.ReedSolomonError:
        return "uncorr", list(symbols)
    if len(errata) == 0:
        return "clean", list(full)
    if len(errata) == 1:
        return "corrected", list(full)
    return "uncorr", list(symbols)


class Mismatch(Exception):
    pass


def encode_flit(header_payload):
    flit = list(header_payload) + [0] * (FLIT_BYTES - CRC_START)
    crc = zlib.crc32(bytes(flit[:CRC_START]))
    for k in range(4):
        flit[CRC_START + k] = (crc >> (8 * k)) & 0xFF

    for interleave in range(INTERLEAVES):
        index = codeword_index(interleave)
        message = [flit[i] for i in index[:-CHECK_SYMBOLS]]
        encoded = list(CODEC.encode(bytearray(message)))
        local = message + local_check_bytes(message)
        if encoded != local:
            raise Mismatch(f"check bytes of codeword {interleave} differ "
                           f"(reedsolo {encoded[-2:]}, local {local[-2:]})")
        if local_syndromes(local) != (0, 0):
            raise Mismatch(f"encoded codeword {interleave} has nonzero "
                           "syndromes")
        for position, byte in zip(index, encoded):
            flit[position] = byte
    return flit


def decode_flit(rx_flit):
    out_flit = list(rx_flit)
    corr = 0
    uncorr = 0
    for interleave in range(INTERLEAVES):
        index = codeword_index(interleave)
        symbols = [rx_flit[i] for i in index]
        status, fixed = rs_decode(symbols)
        local_status, local_fixed = local_decode(symbols)
        if status != local_status or (status != "uncorr"
                                      and fixed != local_fixed):
            raise Mismatch(f"codeword {interleave}: reedsolo {status}, "
                           f"local rule {local_status}")
        if status == "uncorr":
            uncorr = 1
            continue
        if status == "corrected":
            corr |= 1 << interleave
        for position, byte in zip(index, fixed):
            out_flit[position] = byte

    crc = zlib.crc32(bytes(out_flit[:CRC_START]))
    stored = sum(out_flit[CRC_START + k] << (8 * k) for k in range(4))
    crc_match = crc == stored
    good = int(uncorr == 0 and crc_match)
    crc_fail = int(uncorr == 0 and not crc_match)
    return good, corr, uncorr, crc_fail, out_flit


# =============================================================================
# Stimulus
# =============================================================================

def random_flit(rng):
    header = rng.getrandbits(48) & ~0x3
    header |= rng.randrange(3)
    body = [(header >> (8 * k)) & 0xFF for k in range(6)]
    body += [rng.getrandbits(8) for _ in range(CRC_START - 6)]
    return encode_flit(body)


def inject(flit, positions, rng):
    rx_flit = list(flit)
    for position in positions:
        rx_flit[position] ^= rng.randrange(1, 256)
    return rx_flit


def error_counts(positions):
    counts = [0] * INTERLEAVES
    for position in positions:
        counts[position % INTERLEAVES] += 1
    return counts


def flit_hex(flit):
    return bytes(reversed(flit)).hex()


class Writer:
    def __init__(self):
        self.lines = []
        self.kinds = {}

    def add(self, kind, tx_flit, rx_flit, counts):
        good, corr, uncorr, crc_fail, out_flit = decode_flit(rx_flit)
        if good and out_flit != tx_flit:
            raise Mismatch(f"record {len(self.lines)} passes the CRC with a "
                           "wrong flit")
        self.lines.append(
            f"{len(self.lines)} {kind} {counts[0]} {counts[1]} {counts[2]} "
            f"{flit_hex(tx_flit)} {flit_hex(rx_flit)} {good} {corr:x} "
            f"{uncorr} {crc_fail} {flit_hex(out_flit)}")
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        return good, corr, uncorr, crc_fail, out_flit


def is_miscorrection(tx_flit, rx_flit, interleave):
    index = codeword_index(interleave)
    status, fixed = rs_decode([rx_flit[i] for i in index])
    return status == "corrected" and fixed != [tx_flit[i] for i in index]


def generate(rng, writer):
    # Clean flits
    for _ in range(200):
        flit = random_flit(rng)
        writer.add("clean", flit, flit, [0, 0, 0])

    # Every byte position once, then in random order again
    sweep = list(range(FLIT_BYTES))
    rng.shuffle(sweep)
    for position in list(range(FLIT_BYTES)) + sweep:
        flit = random_flit(rng)
        writer.add("single", flit, inject(flit, [position], rng),
                   error_counts([position]))

    # One error in each codeword
    for _ in range(500):
        flit = random_flit(rng)
        positions = [rng.choice(codeword_index(i)) for i in range(INTERLEAVES)]
        writer.add("single", flit, inject(flit, positions, rng),
                   error_counts(positions))

    # One error in two codewords
    for _ in range(200):
        flit = random_flit(rng)
        pair = rng.sample(range(INTERLEAVES), 2)
        positions = [rng.choice(codeword_index(i)) for i in pair]
        writer.add("single", flit, inject(flit, positions, rng),
                   error_counts(positions))

    # Two or three errors in one codeword, others clean or single
    for count in range(800):
        flit = random_flit(rng)
        interleave = rng.randrange(INTERLEAVES)
        positions = rng.sample(codeword_index(interleave), rng.choice([2, 3]))
        if count % 4 == 3:
            for other in range(INTERLEAVES):
                if other != interleave:
                    positions.append(rng.choice(codeword_index(other)))
        writer.add("multi", flit, inject(flit, positions, rng),
                   error_counts(positions))

    # Two errors that the code decodes to another codeword
    found = 0
    while found < 200:
        flit = random_flit(rng)
        interleave = rng.randrange(INTERLEAVES)
        positions = rng.sample(codeword_index(interleave), 2)
        rx_flit = inject(flit, positions, rng)
        if not is_miscorrection(flit, rx_flit, interleave):
            continue
        _, _, uncorr, crc_fail, _ = writer.add(
            "miscorrect", flit, rx_flit, error_counts(positions))
        if uncorr or not crc_fail:
            raise Mismatch("miscorrection not rejected by the CRC")
        found += 1


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--out", default=DEFAULT_OUT)
    args = parser.parse_args()

    gf_init()
    rng = random.Random(args.seed)
    writer = Writer()
    try:
        generate(rng, writer)
    except Mismatch as error:
        sys.exit(f"gen_vectors.py: reference mismatch: {error}")

    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    header = [
        f"# Generated by dv/scripts/gen_vectors.py with seed {args.seed}",
        "# id kind nerr0 nerr1 nerr2 tx_flit rx_flit good corr uncorr "
        "crc_fail out_flit",
    ]
    out.write_text("\n".join(header + writer.lines) + "\n")
    summary = ", ".join(f"{kind} {n}" for kind, n in writer.kinds.items())
    print(f"gen_vectors.py: {len(writer.lines)} records ({summary}) "
          f"written to {out}")


if __name__ == "__main__":
    main()
