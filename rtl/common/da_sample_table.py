#!/usr/bin/env python3

import os
import sys

SEGMENTS = 80
SEGMENT_CODES = 24
LINEAR_CODES = 128
LINEAR_STEP = 128
FIRST_BASE = 1 << 14
STEP_NUMERATOR = 1944
STEP_SHIFT = 20
MANTISSA_W = 11
EXPONENT_MAX = 15
SLOT_BITS = 5               # bits after the leading one that pick a candidate
SLOT_FIRST_LEAD = 14        # leading-one positions covered by the segments
SLOT_LAST_LEAD = 18
RECIPROCAL_W = 16
OFFSET_W = 15               # rounding offset within a segment
BASE_W = 20
STEP_W = 10
SEGMENT_W = 7
SLOT_INDEX_W = 8

OUTPUT = "da_sample_table_pkg.sv"


def fail(message):
    sys.exit("da_sample_table.py: " + message)


def build_segments():
    base = [FIRST_BASE]
    step = []
    for segment in range(SEGMENTS):
        step.append((base[segment] * STEP_NUMERATOR) >> STEP_SHIFT)
        base.append(base[segment] + SEGMENT_CODES * step[segment])
    return base, step


def exponent0_wide(mantissa, base, step):
    if mantissa < LINEAR_CODES:
        return LINEAR_STEP * mantissa
    segment, offset = divmod(mantissa - LINEAR_CODES, SEGMENT_CODES)
    return base[segment] + offset * step[segment]


def code_wide(code, base, step):
    exponent, mantissa = code >> MANTISSA_W, code & ((1 << MANTISSA_W) - 1)
    if exponent == 0:
        return exponent0_wide(mantissa, base, step)
    return ((1 << MANTISSA_W) + mantissa) << (exponent + 7)


def find_reciprocal(step, limit):
    """Least shift whose rounded-up reciprocal gives d div step for every d below limit."""
    for shift in range(1, 40):
        reciprocal = -(-(1 << shift) // step)
        if all((d * reciprocal) >> shift == d // step for d in range(limit)):
            return reciprocal, shift
    fail("no exact reciprocal for step %d" % step)


def main():
    base, step = build_segments()
    codes = 1 << (MANTISSA_W + 4)
    wide = [code_wide(code, base, step) for code in range(codes)]

    # ORDER AND RANGE
    if any(wide[code + 1] <= wide[code] for code in range(codes - 1)):
        fail("sample values are not strictly increasing")
    first_exponent1 = 1 << (MANTISSA_W + 8)
    last_exponent0 = wide[(1 << MANTISSA_W) - 1]
    if not base[SEGMENTS - 1] < last_exponent0 < first_exponent1 < base[SEGMENTS]:
        fail("segment 79 does not end between its last code and e = 1")
    if max(base) >= 1 << BASE_W or max(step) >= 1 << STEP_W:
        fail("a base or step does not fit its field")
    for code in range(codes - 1):
        if wide[code] >= FIRST_BASE:
            half_gap = (wide[code + 1] - wide[code]) / 2
            if half_gap > 0.000927 * wide[code]:
                fail("half gap above code %d exceeds 0.0927 %%" % code)

    # ROUNDING CONSTANTS PER SEGMENT
    # The encoder rounds with n = ((v - base + floor(step / 2)) * reciprocal) >> shift,
    # and forces n = 24 from the midpoint to the next code up, which differs from the
    # step only above the last code of segment 79.
    reciprocal = []
    shift = []
    biased_base = []
    up_point = []
    for segment in range(SEGMENTS):
        last_code = base[segment] + (SEGMENT_CODES - 1) * step[segment]
        next_code = base[segment + 1] if segment + 1 < SEGMENTS else first_exponent1
        up = last_code + (next_code - last_code + 1) // 2
        limit = up - base[segment] + step[segment] // 2
        if limit > 1 << OFFSET_W:
            fail("offset of segment %d does not fit" % segment)
        value, bits = find_reciprocal(step[segment], limit)
        if value >= 1 << RECIPROCAL_W:
            fail("reciprocal of segment %d does not fit" % segment)
        reciprocal.append(value)
        shift.append(bits)
        biased_base.append(base[segment] - step[segment] // 2)
        up_point.append(up)

    # CANDIDATE SEGMENT PER LEADING ONE AND NEXT BITS
    candidate = []
    for lead in range(SLOT_FIRST_LEAD, SLOT_LAST_LEAD + 1):
        width = 1 << (lead - SLOT_BITS)
        for slot in range(1 << SLOT_BITS):
            low = (1 << lead) + slot * width
            high = low + width - 1
            segment = max(s for s in range(SEGMENTS) if base[s] <= low)
            if segment + 2 <= SEGMENTS and high >= base[segment + 2]:
                fail("slot at %d spans more than two segments" % low)
            candidate.append(segment)

    # ENCODER MODEL AGAINST THE NEAREST CODE
    def encode(value):
        if value < FIRST_BASE:
            return (value + LINEAR_STEP // 2) // LINEAR_STEP
        if value >= first_exponent1:
            lead = value.bit_length() - 1
            bits = lead - MANTISSA_W
            code = ((lead - 19) << MANTISSA_W) + ((value + (1 << (bits - 1))) >> bits)
            return min(code, codes - 1)
        lead = value.bit_length() - 1
        slot = (value >> (lead - SLOT_BITS)) & ((1 << SLOT_BITS) - 1)
        segment = candidate[((lead - SLOT_FIRST_LEAD) << SLOT_BITS) + slot]
        if value >= base[segment + 1]:
            segment += 1
        if value >= up_point[segment]:
            offset = SEGMENT_CODES
        else:
            offset = ((value - biased_base[segment]) * reciprocal[segment]) >> shift[segment]
        return LINEAR_CODES + SEGMENT_CODES * segment + offset

    nearest = 0
    for value in range(first_exponent1 + (1 << 12)):
        while nearest + 1 < codes and 2 * value >= wide[nearest] + wide[nearest + 1]:
            nearest += 1
        if encode(value) != nearest:
            fail("encoder model rounds %d to %d, nearest is %d" % (value, encode(value), nearest))

    write_package(base, step, reciprocal, shift, biased_base, up_point, candidate)


def table(name, width, values, per_line=8):
    lines = []
    for start in range(0, len(values), per_line):
        chunk = values[start:start + per_line]
        lines.append("    " + ", ".join("%d'd%d" % (width, value) for value in chunk))
    return (
        "  localparam logic [%d:0][%d:0] %s = {\n" % (len(values) - 1, width - 1, name)
        + ",\n".join(reversed_lines(lines))
        + "\n  };\n"
    )


def padded(values, width):
    # Repeat the last entry up to a power of two, so that no index of the
    # field's width reads past the end of a table.
    return values + [values[-1]] * ((1 << width) - len(values))


def reversed_lines(lines):
    # A packed array literal lists the highest index first.
    flat = []
    for line in lines:
        flat.extend(item.strip() for item in line.split(","))
    flat.reverse()
    return ["    " + ", ".join(flat[i:i + 8]) for i in range(0, len(flat), 8)]


def write_package(base, step, reciprocal, shift, biased_base, up_point, candidate):
    slots = len(candidate)
    text = []
    text.append("// Generated by rtl/common/da_sample_table.py, do not edit.\n")
    text.append("package da_sample_table_pkg;\n\n")
    text.append("  // Each block reads its own subset of the tables.\n")
    text.append("  /* verilator lint_off UNUSEDPARAM */\n\n")
    text.append("  // GEOMETRY\n")
    text.append("  localparam int unsigned SEGMENTS = %d;\n" % SEGMENTS)
    text.append("  localparam int unsigned SEGMENT_CODES = %d;\n" % SEGMENT_CODES)
    text.append("  localparam int unsigned LINEAR_CODES = %d;\n" % LINEAR_CODES)
    text.append("  localparam int unsigned BASE_W = %d;\n" % BASE_W)
    text.append("  localparam int unsigned STEP_W = %d;\n" % STEP_W)
    text.append("  localparam int unsigned SEGMENT_W = %d;\n" % SEGMENT_W)
    text.append("  localparam int unsigned SLOT_INDEX_W = %d;\n" % SLOT_INDEX_W)
    text.append("  localparam int unsigned RECIPROCAL_W = %d;\n" % RECIPROCAL_W)
    text.append("  localparam int unsigned SHIFT_W = 5;\n")
    text.append("  localparam int unsigned OFFSET_W = %d;\n" % OFFSET_W)
    text.append("  localparam int unsigned SLOT_BITS = %d;\n" % SLOT_BITS)
    text.append("  localparam int unsigned SLOT_FIRST_LEAD = %d;\n" % SLOT_FIRST_LEAD)
    text.append("  localparam int unsigned SLOT_LAST_LEAD = %d;\n" % SLOT_LAST_LEAD)
    text.append("  localparam int unsigned SLOTS = %d;\n\n" % slots)

    text.append("  // SEGMENT BASES AND STEPS\n")
    text.append("  // BASE[80] ends segment 79 and is not a code. Tables indexed by a segment or\n")
    text.append("  // a slot repeat their last entry up to a power of two.\n")
    text.append(table("BASE", BASE_W, padded(base, SEGMENT_W)))
    text.append(table("STEP", STEP_W, step))

    text.append("\n  // ENCODER ROUNDING\n")
    text.append(table("BIASED_BASE", BASE_W, padded(biased_base, SEGMENT_W)))
    text.append(table("UP_POINT", BASE_W, padded(up_point, SEGMENT_W)))
    text.append(table("RECIPROCAL", RECIPROCAL_W, padded(reciprocal, SEGMENT_W)))
    text.append(table("SHIFT", 5, padded(shift, SEGMENT_W)))
    text.append(table("CANDIDATE", SEGMENT_W, padded(candidate, SLOT_INDEX_W)))

    # Decoder lookup by mantissa bits [10:3]: segment base, step and the offset's high part.
    decode_base = []
    decode_step = []
    decode_third = []
    for index in range(1 << (MANTISSA_W - 3)):
        if index < LINEAR_CODES >> 3:
            decode_base.append(0)
            decode_step.append(0)
            decode_third.append(0)
            continue
        segment, third = divmod(index - (LINEAR_CODES >> 3), SEGMENT_CODES >> 3)
        decode_base.append(base[segment])
        decode_step.append(step[segment])
        decode_third.append(third)
    text.append("\n  // DECODER LOOKUP BY MANTISSA BITS [10:3]\n")
    text.append(table("DECODE_BASE", BASE_W, decode_base))
    text.append(table("DECODE_STEP", STEP_W, decode_step))
    text.append(table("DECODE_THIRD", 2, decode_third))
    text.append("\n  /* verilator lint_on UNUSEDPARAM */\n\nendpackage\n")

    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), OUTPUT)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("".join(text))


if __name__ == "__main__":
    main()
