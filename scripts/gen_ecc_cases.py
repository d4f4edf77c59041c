#!/usr/bin/env python3
"""Reed-Solomon line case generator."""

import argparse
import os
import random
import sys

import numpy as np

try:
    import galois
except ImportError:
    sys.exit("gen_ecc_cases: the Python package galois is missing (make venv installs it)")

DEVICES = 10
DATA_DEVICES = 8
CODEWORDS = 8
DEVICE_MASK = (1 << 64) - 1
LINE_MASK = (1 << 512) - 1
FULL_MASK = DEVICE_MASK

RESULT_CLEAN = 0
RESULT_CORRECTED = 1
RESULT_POISON = 2

FAULT_NONE = 0
FAULT_FORCE = 1
FAULT_FLIP = 2

DOUBLE_TRIALS = 100_000

GF = galois.GF(2**8)
CODE = galois.ReedSolomon(255, 253, field=GF)
ALPHA = GF(2)


def check_conventions():
    """Stop unless galois builds the field and code that the specification names."""
    if int(GF.irreducible_poly) != 0x11D or GF.primitive_element != ALPHA:
        sys.exit(f"gen_ecc_cases: unexpected field {GF.irreducible_poly}")
    x = galois.Poly.Degrees([1], field=GF)
    generator = (x - ALPHA) * (x - ALPHA**2)
    if CODE.generator_poly != generator or not CODE.is_systematic:
        sys.exit(f"gen_ecc_cases: unexpected generator {CODE.generator_poly}")

    # Compare the shortened code with m(x) x^2 mod g(x), device d at x^(9-d)
    rng = random.Random(0)
    for _ in range(20):
        message = [rng.getrandbits(8) for _ in range(DATA_DEVICES)]
        remainder = galois.Poly(message + [0, 0], field=GF) % generator
        expected = remainder.coefficients(2).tolist()
        codeword = CODE.encode(GF(message)).tolist()
        if codeword[:DATA_DEVICES] != message or codeword[DATA_DEVICES:] != expected:
            sys.exit(f"gen_ecc_cases: galois codeword {codeword} breaks the byte order")
    if encode(0) != 0:
        sys.exit("gen_ecc_cases: an all-zero line must have zero check bits")


def split_devices(data, check):
    """Return the ten 64-bit device values of a stored line."""
    values = [(data >> (64 * device)) & DEVICE_MASK for device in range(DATA_DEVICES)]
    return values + [check & DEVICE_MASK, check >> 64]


def join_devices(values):
    data = 0
    for device in range(DATA_DEVICES):
        data |= values[device] << (64 * device)
    return data, values[8] | (values[9] << 64)


def to_codewords(values):
    """Byte k of every device forms codeword k."""
    rows = [[(values[device] >> (8 * k)) & 0xFF for device in range(DEVICES)] for k in range(CODEWORDS)]
    return GF(np.array(rows, dtype=np.uint8))


def from_codewords(codewords):
    values = [0] * DEVICES
    for k, row in enumerate(codewords.tolist()):
        for device, byte in enumerate(row):
            values[device] |= byte << (8 * k)
    return values


def encode(data):
    rows = [[(data >> (64 * device + 8 * k)) & 0xFF for device in range(DATA_DEVICES)] for k in range(CODEWORDS)]
    codewords = CODE.encode(GF(np.array(rows, dtype=np.uint8)))
    return join_devices(from_codewords(codewords))[1]


def merge(old, new, mask):
    merged = old
    for byte in range(64):
        if (mask >> byte) & 1:
            field = 0xFF << (8 * byte)
            merged = (merged & ~field) | (new & field)
    return merged


# Syndromes at a and a^2, and the locator a^(9-d) of each device
PARITY_CHECK = GF([[ALPHA ** (j * (DEVICES - 1 - d)) for d in range(DEVICES)] for j in (1, 2)])
LOCATOR_DEVICE = {int(ALPHA ** (DEVICES - 1 - d)): d for d in range(DEVICES)}


def spec_decode(data, check):
    """Decode a line by the rule of the specification: (result, device, data)."""
    codewords = to_codewords(split_devices(data, check))
    syndromes = codewords @ PARITY_CHECK.T
    devices = set()
    fixes = {}
    single = True
    for k in range(CODEWORDS):
        first, second = syndromes[k]
        if first == 0 and second == 0:
            continue
        if first == 0 or second == 0:
            single = False
            continue
        locator = int(second / first)
        device = LOCATOR_DEVICE.get(locator)
        if device is None:
            single = False
            continue
        devices.add(device)
        fixes[k] = (device, first / GF(locator))
    if not devices and single:
        return RESULT_CLEAN, 0, data
    if not single or len(devices) != 1:
        return RESULT_POISON, 0, data
    for k, (device, value) in fixes.items():
        codewords[k, device] -= value
    fixed_data, _ = join_devices(from_codewords(codewords))
    return RESULT_CORRECTED, devices.pop(), fixed_data


def galois_decode(data, check):
    """Per-codeword decode by galois, for single-device cases only."""
    codewords = to_codewords(split_devices(data, check))
    messages, errors = CODE.decode(codewords, errors=True)
    if np.any(errors < 0):
        return None
    rows = messages.tolist()
    return sum(rows[k][d] << (64 * d + 8 * k) for k in range(CODEWORDS) for d in range(DATA_DEVICES))


def with_device(data, check, device, value):
    values = split_devices(data, check)
    values[device] = value
    return join_devices(values)


def random_nonzero(rng, bits):
    value = 0
    while value == 0:
        value = rng.getrandbits(bits)
    return value


def random_mask(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return rng.getrandbits(64)
    if kind == 1:
        return 1 << rng.randrange(64)
    if kind == 2:
        low = rng.randrange(64)
        high = rng.randrange(low, 64)
        return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)
    field = 0xFF << (8 * rng.randrange(8))
    return field if rng.randrange(2) else FULL_MASK & ~field


def encode_cases(rng):
    lines = []
    for new, old, mask in (
        (0, 0, FULL_MASK),
        (LINE_MASK, 0, FULL_MASK),
        (0, LINE_MASK, FULL_MASK),
        (LINE_MASK, LINE_MASK, FULL_MASK),
    ):
        lines.append((new, old, mask))
    for _ in range(96):
        lines.append((rng.getrandbits(512), rng.getrandbits(512), FULL_MASK))
    for old, new in ((0, LINE_MASK), (LINE_MASK, 0)):
        for byte in range(64):
            lines.append((new, old, 1 << byte))
    lines.append((rng.getrandbits(512), rng.getrandbits(512), 0))
    for _ in range(100):
        lines.append((rng.getrandbits(512), rng.getrandbits(512), random_mask(rng)))

    cases = []
    for new, old, mask in lines:
        merged = merge(old, new, mask)
        check = encode(merged)
        if spec_decode(merged, check)[0] != RESULT_CLEAN:
            sys.exit("gen_ecc_cases: an encoded line does not decode clean")
        cases.append(f"{new:0128x} {old:0128x} {mask:016x} {merged:0128x} {check:032x}")
    return cases


def decode_line(data, check):
    result, device, fixed = spec_decode(data, check)
    return f"{data:0128x} {check:032x} {result:x} {device:x} {fixed:0128x}", result, fixed


def single_cases(rng):
    cases = []
    for _ in range(10):
        data = rng.getrandbits(512)
        check = encode(data)
        cases.append(decode_line(data, check)[0])

    for device in range(DEVICES):
        values = [rng.getrandbits(64) for _ in range(16)]
        values += [0, 0, DEVICE_MASK, DEVICE_MASK]
        for index, value in enumerate(values):
            data = rng.getrandbits(512)
            check = encode(data)
            if index < 16:
                error = random_nonzero(rng, 64) if index < 12 else random_nonzero(rng, 8) << (8 * rng.randrange(8))
                current = split_devices(data, check)[device]
                value = current ^ error
            bad_data, bad_check = with_device(data, check, device, value)
            line, result, fixed = decode_line(bad_data, bad_check)
            if fixed != data or galois_decode(bad_data, bad_check) != data:
                sys.exit(f"gen_ecc_cases: device {device} error not corrected")
            if result != (RESULT_CLEAN if (bad_data, bad_check) == (data, check) else RESULT_CORRECTED):
                sys.exit(f"gen_ecc_cases: device {device} error gives result {result}")
            cases.append(line)

    # Two devices wrong in different codewords, each codeword alone correctable
    for _ in range(20):
        data = rng.getrandbits(512)
        check = encode(data)
        first, second = rng.sample(range(DEVICES), 2)
        lane_first, lane_second = rng.sample(range(CODEWORDS), 2)
        values = split_devices(data, check)
        values[first] ^= random_nonzero(rng, 8) << (8 * lane_first)
        values[second] ^= random_nonzero(rng, 8) << (8 * lane_second)
        line, result, _ = decode_line(*join_devices(values))
        if result != RESULT_POISON:
            sys.exit("gen_ecc_cases: two devices in two codewords not poison")
        cases.append(line)

    # Two devices wrong in one codeword, some of which the rule must miscorrect
    misses = 0
    flagged = 0
    while misses < 10 or flagged < 20:
        data = rng.getrandbits(512)
        check = encode(data)
        first, second = rng.sample(range(DEVICES), 2)
        lane = rng.randrange(CODEWORDS)
        values = split_devices(data, check)
        values[first] ^= random_nonzero(rng, 8) << (8 * lane)
        values[second] ^= random_nonzero(rng, 8) << (8 * lane)
        line, result, _ = decode_line(*join_devices(values))
        if result == RESULT_POISON and flagged < 20:
            flagged += 1
            cases.append(line)
        elif result != RESULT_POISON and misses < 10:
            misses += 1
            cases.append(line)
    return cases


def line_codewords(data, check):
    """Stack lines into an (N, 8, 10) byte array of codewords."""
    raw = b"".join(d.to_bytes(64, "little") + c.to_bytes(16, "little") for d, c in zip(data, check))
    return np.frombuffer(raw, dtype=np.uint8).reshape(-1, DEVICES, CODEWORDS).transpose(0, 2, 1)


def encode_batch(data):
    raw = b"".join(d.to_bytes(64, "little") for d in data)
    messages = np.frombuffer(raw, dtype=np.uint8).reshape(-1, DATA_DEVICES, CODEWORDS).transpose(0, 2, 1)
    codewords = CODE.encode(GF(messages.reshape(-1, DATA_DEVICES))).reshape(-1, CODEWORDS, DEVICES)
    checks = np.ascontiguousarray(codewords[:, :, DATA_DEVICES:].transpose(0, 2, 1)).astype(np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in checks]


def poison_batch(data, check):
    """Flag the lines that the specification rule must return as poison."""
    codewords = GF(line_codewords(data, check).reshape(-1, DEVICES))
    syndromes = (codewords @ PARITY_CHECK.T).view(np.ndarray).astype(np.int64)
    first, second = syndromes[:, 0], syndromes[:, 1]
    both = (first != 0) & (second != 0)
    device = np.full(first.shape, -1)
    ratio = (GF(np.where(both, second, 1)) / GF(np.where(both, first, 1))).view(np.ndarray)
    for locator, index in LOCATOR_DEVICE.items():
        device[both & (ratio == locator)] = index
    zero = (first == 0) & (second == 0)
    bad = ~zero & (device < 0)
    device = np.where(zero, -1, device).reshape(-1, CODEWORDS)
    high = device.max(axis=1)
    low = np.where(device < 0, DEVICES, device).min(axis=1)
    mixed = (high >= 0) & (low != high)
    return bad.reshape(-1, CODEWORDS).any(axis=1) | mixed


def double_cases(rng, trials):
    data = [rng.getrandbits(512) for _ in range(trials)]
    check = encode_batch(data)
    if any(check[index] != encode(data[index]) for index in range(0, trials, 5000)):
        sys.exit("gen_ecc_cases: batch and line encode disagree")
    print(f"gen_ecc_cases: encoded {trials} lines for the two-device trials", flush=True)

    # Corrupt two distinct devices of every line
    bad_data = []
    bad_check = []
    for index in range(trials):
        first, second = rng.sample(range(DEVICES), 2)
        values = split_devices(data[index], check[index])
        values[first] ^= random_nonzero(rng, 64)
        values[second] ^= random_nonzero(rng, 64)
        line_data, line_check = join_devices(values)
        bad_data.append(line_data)
        bad_check.append(line_check)
    poison = poison_batch(bad_data, bad_check)

    # Decode the rare non-poison lines and a sample of the rest one by one
    cases = []
    misses = 0
    for index in range(trials):
        if not poison[index] or index % 997 == 0:
            line, result, _ = decode_line(bad_data[index], bad_check[index])
            if (result == RESULT_POISON) != bool(poison[index]):
                sys.exit(f"gen_ecc_cases: batch and line decode disagree on trial {index}")
        else:
            line = f"{bad_data[index]:0128x} {bad_check[index]:032x} {RESULT_POISON:x} 0 {bad_data[index]:0128x}"
            result = RESULT_POISON
        if result != RESULT_POISON:
            misses += 1
        cases.append(line)
        if (index + 1) % 20_000 == 0:
            print(f"gen_ecc_cases: {index + 1} two-device trials, {misses} expected misses", flush=True)
    return cases


def poison_cases(rng):
    faults = [(0, FAULT_NONE, 0)]
    for device in range(DEVICES):
        faults.append((device, FAULT_FORCE, 0))
        faults.append((device, FAULT_FORCE, DEVICE_MASK))
    for _ in range(40):
        faults.append((rng.randrange(DEVICES), FAULT_FLIP, random_nonzero(rng, 64)))

    cases = []
    for device, mode, value in faults:
        new = rng.getrandbits(512)
        old = rng.getrandbits(512)
        mask = rng.choice((FULL_MASK, 0, rng.getrandbits(64)))
        cases.append(f"{new:0128x} {old:0128x} {mask:016x} {device:x} {mode:x} {value:016x} {RESULT_POISON:x}")
    return cases


def write_cases(path, title, columns, cases):
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path, "w") as handle:
        handle.write(f"# Generated by scripts/gen_ecc_cases.py, {title}. Columns: {columns}\n")
        for line in cases:
            handle.write(line + "\n")
    print(f"gen_ecc_cases: wrote {len(cases)} cases to {path}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases/ecc", help="folder of the small case files")
    parser.add_argument("--double", help="path of the two-device trial file")
    parser.add_argument("--trials", type=int, default=DOUBLE_TRIALS)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    check_conventions()
    print("gen_ecc_cases: field 0x11D, roots a and a^2, device d at x^(9-d)", flush=True)

    decode_columns = "data check result device expected_data"
    if options.out:
        rng = random.Random(options.seed)
        write_cases(
            os.path.join(options.out, "encode.txt"),
            f"seed {options.seed}, merged line encodes",
            "new old mask expected_data expected_check",
            encode_cases(rng),
        )
        write_cases(
            os.path.join(options.out, "single.txt"),
            f"seed {options.seed}, clean lines, single-device errors and two-device errors in few codewords",
            decode_columns,
            single_cases(rng),
        )
        write_cases(
            os.path.join(options.out, "poison.txt"),
            f"seed {options.seed}, poison writes and one-device faults (mode 0 none, 1 force, 2 flip)",
            "new old mask device mode value result",
            poison_cases(rng),
        )
    if options.double:
        rng = random.Random(options.seed + 1000)
        write_cases(
            options.double,
            f"seed {options.seed + 1000}, {options.trials} two-device error trials",
            decode_columns,
            double_cases(rng, options.trials),
        )


if __name__ == "__main__":
    main()
