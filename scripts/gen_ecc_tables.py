#!/usr/bin/env python3
"""Write rtl/core/jpm_ecc_pkg.sv, the constants of the Reed-Solomon (10,8) line code."""

import argparse
import random
import sys

PRIMITIVE = 0x11D
DEVICES = 10
DATA_DEVICES = 8
CODEWORDS = 8
POISON_SEED = 0x4A504D


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a & 0x100:
            a ^= PRIMITIVE
    return product


def gf_pow(a, n):
    result = 1
    for _ in range(n % 255):
        result = gf_mul(result, a)
    return result


ALPHA = 2
INV_ALPHA = gf_pow(ALPHA, 254)


def poly_mod(dividend, divisor):
    # Coefficient lists, highest power first, divisor monic
    remainder = list(dividend)
    for index in range(len(dividend) - len(divisor) + 1):
        factor = remainder[index]
        if factor:
            for offset, coefficient in enumerate(divisor):
                remainder[index + offset] ^= gf_mul(coefficient, factor)
    return remainder[-(len(divisor) - 1):]


# Generator (x - a)(x - a^2), highest power first
GENERATOR = [1, ALPHA ^ gf_pow(ALPHA, 2), gf_mul(ALPHA, gf_pow(ALPHA, 2))]


def encode(data):
    """Check bytes of devices 8 and 9 for eight data bytes, device d at x^(9-d)."""
    return poly_mod(list(data) + [0, 0], GENERATOR)


def position(device):
    return DEVICES - 1 - device


def syndromes(word):
    s1 = s2 = 0
    for device, byte in enumerate(word):
        s1 ^= gf_mul(byte, gf_pow(ALPHA, position(device)))
        s2 ^= gf_mul(byte, gf_pow(ALPHA, 2 * position(device)))
    return s1, s2


def decode_word(word):
    """Return ('clean', None), ('single', device) or ('bad', None)."""
    s1, s2 = syndromes(word)
    if s1 == 0 and s2 == 0:
        return "clean", None
    if s1 == 0 or s2 == 0:
        return "bad", None
    for device in range(DEVICES):
        if s2 == gf_mul(s1, gf_pow(ALPHA, position(device))):
            return "single", device
    return "bad", None


def decode_line(words):
    """Line verdict: 'clean', 'corrected' or 'poison'."""
    devices = set()
    for word in words:
        verdict, device = decode_word(word)
        if verdict == "bad":
            return "poison"
        if verdict == "single":
            devices.add(device)
    if not devices:
        return "clean"
    return "corrected" if len(devices) == 1 else "poison"


def variants(words):
    yield "as written", words
    for device in range(DEVICES):
        for fill in (0x00, 0xFF):
            stuck = [list(word) for word in words]
            for word in stuck:
                word[device] = fill
            yield f"device {device} reads {fill:#04x}", stuck


def poison_ok(words):
    if len({tuple(word) for word in words}) != CODEWORDS:
        return False
    if any(byte in (0x00, 0xFF) for word in words for byte in word):
        return False
    for _, variant in variants(words):
        if any(decode_word(word)[0] != "bad" for word in variant):
            return False
        if decode_line(variant) != "poison":
            return False
    return True


def self_check():
    generator = random.Random(1)
    for _ in range(200):
        data = [generator.randrange(256) for _ in range(DATA_DEVICES)]
        word = data + encode(data)
        assert syndromes(word) == (0, 0)
        device = generator.randrange(DEVICES)
        value = generator.randrange(1, 256)
        bad = list(word)
        bad[device] ^= value
        assert decode_word(bad) == ("single", device)
    assert encode([0] * DATA_DEVICES) == [0, 0]
    print("self-check: encoder and single-error decoder agree on 200 random words")


def find_poison():
    generator = random.Random(POISON_SEED)
    for attempt in range(1, 100001):
        words = [[generator.randrange(256) for _ in range(DEVICES)] for _ in range(CODEWORDS)]
        if poison_ok(words):
            print(f"poison: pattern found on attempt {attempt}")
            return words
    sys.exit("poison: no pattern found")


def coefficient_table(name, values):
    body = ", ".join(f"8'h{value:02X}" for value in values)
    return f"  localparam logic [7:0] {name}[{len(values)}] = '{{{body}}};\n"


def line_hex(words, first, last):
    # Device d, byte k sits at bits 64d+8k of the device-major line
    value = 0
    for device in range(first, last):
        for codeword in range(CODEWORDS):
            value |= words[codeword][device] << (64 * (device - first) + 8 * codeword)
    width = 64 * (last - first)
    return f"{width}'h{value:0{width // 4}X}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="rtl/core/jpm_ecc_pkg.sv")
    options = parser.parse_args()

    self_check()

    check_hi, check_lo = [], []
    for device in range(DATA_DEVICES):
        unit = [0] * DATA_DEVICES
        unit[device] = 1
        hi, lo = encode(unit)
        check_hi.append(hi)
        check_lo.append(lo)
    syn1 = [gf_pow(ALPHA, position(device)) for device in range(DEVICES)]
    syn2 = [gf_pow(ALPHA, 2 * position(device)) for device in range(DEVICES)]
    value = [gf_pow(INV_ALPHA, position(device)) for device in range(DEVICES)]

    words = find_poison()
    for label, variant in variants(words):
        assert decode_line(variant) == "poison", label
    print(f"poison: uncorrectable in every codeword in all {2 * DEVICES + 1} cases")

    text = "// Reed-Solomon line code constants\n"
    text += "// Generated by scripts/gen_ecc_tables.py. Do not edit.\n\n"
    text += "package jpm_ecc_pkg;\n\n"
    text += "  // Check bytes of devices 8 and 9 per data device\n"
    text += coefficient_table("ECC_CHECK_HI", check_hi)
    text += coefficient_table("ECC_CHECK_LO", check_lo)
    text += "\n  // Syndrome weights a^p and a^2p, p = 9 - device\n"
    text += coefficient_table("ECC_SYN1", syn1)
    text += coefficient_table("ECC_SYN2", syn2)
    text += "\n  // Error value scale a^-p\n"
    text += coefficient_table("ECC_VALUE", value)
    text += "\n  // Stored poison line\n"
    text += f"  localparam logic [511:0] ECC_POISON_DATA = {line_hex(words, 0, DATA_DEVICES)};\n"
    text += f"  localparam logic [127:0] ECC_POISON_CHECK = {line_hex(words, DATA_DEVICES, DEVICES)};\n"
    text += "\nendpackage\n"
    with open(options.out, "w") as handle:
        handle.write(text)
    print(f"wrote {options.out}")


if __name__ == "__main__":
    main()
