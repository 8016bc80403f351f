#!/usr/bin/env python3
"""Convert a Spike --log-commits log into a Chios-PF commit-and-access trace."""

import argparse
import re
import sys

LINE_RE = re.compile(r"^core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")

# slti x0, x0, id
MARKER_MASK = 0x000FFFFF
MARKER_MATCH = 0x00002013


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, width):
    sign = 1 << (width - 1)
    return (value & (sign - 1)) - (value & sign)


def enc_r(funct7, rs2, rs1, funct3, rd, opcode):
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def enc_i(imm, rs1, funct3, rd, opcode):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def enc_s(imm, rs2, rs1, funct3, opcode):
    imm &= 0xFFF
    return ((imm >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((imm & 0x1F) << 7) | opcode


def enc_b(imm, rs2, rs1, funct3):
    imm &= 0x1FFF
    return ((bits(imm, 12, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15)
            | (funct3 << 12) | (bits(imm, 4, 1) << 8) | (bits(imm, 11, 11) << 7) | 0x63)


def enc_j(imm, rd):
    imm &= 0x1FFFFF
    return ((bits(imm, 20, 20) << 31) | (bits(imm, 10, 1) << 21) | (bits(imm, 11, 11) << 20)
            | (bits(imm, 19, 12) << 12) | (rd << 7) | 0x6F)


def expand_rvc(c):
    """Return the 32-bit instruction that a 16-bit RV64C instruction stands for."""
    quadrant = c & 3
    funct3 = bits(c, 15, 13)
    rd_full = bits(c, 11, 7)
    rs2_full = bits(c, 6, 2)
    rs1_short = bits(c, 9, 7) + 8
    rs2_short = bits(c, 4, 2) + 8
    imm6 = sext((bits(c, 12, 12) << 5) | bits(c, 6, 2), 6)
    shamt = (bits(c, 12, 12) << 5) | bits(c, 6, 2)

    if quadrant == 0:
        uimm_d = (bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6)
        uimm_w = (bits(c, 12, 10) << 3) | (bits(c, 6, 6) << 2) | (bits(c, 5, 5) << 6)
        if funct3 == 0:
            nzuimm = ((bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bits(c, 6, 6) << 2)
                      | (bits(c, 5, 5) << 3))
            return enc_i(nzuimm, 2, 0, rs2_short, 0x13)
        if funct3 == 1:
            return enc_i(uimm_d, rs1_short, 3, rs2_short, 0x07)
        if funct3 == 2:
            return enc_i(uimm_w, rs1_short, 2, rs2_short, 0x03)
        if funct3 == 3:
            return enc_i(uimm_d, rs1_short, 3, rs2_short, 0x03)
        if funct3 == 5:
            return enc_s(uimm_d, rs2_short, rs1_short, 3, 0x27)
        if funct3 == 6:
            return enc_s(uimm_w, rs2_short, rs1_short, 2, 0x23)
        if funct3 == 7:
            return enc_s(uimm_d, rs2_short, rs1_short, 3, 0x23)

    elif quadrant == 1:
        if funct3 == 0:
            return enc_i(imm6, rd_full, 0, rd_full, 0x13)
        if funct3 == 1:
            return enc_i(imm6, rd_full, 0, rd_full, 0x1B)
        if funct3 == 2:
            return enc_i(imm6, 0, 0, rd_full, 0x13)
        if funct3 == 3:
            if rd_full == 2:
                nzimm = sext((bits(c, 12, 12) << 9) | (bits(c, 6, 6) << 4) | (bits(c, 5, 5) << 6)
                             | (bits(c, 4, 3) << 7) | (bits(c, 2, 2) << 5), 10)
                return enc_i(nzimm, 2, 0, 2, 0x13)
            return ((imm6 & 0xFFFFF) << 12) | (rd_full << 7) | 0x37
        if funct3 == 4:
            funct2 = bits(c, 11, 10)
            if funct2 == 0:
                return enc_i(shamt, rs1_short, 5, rs1_short, 0x13)
            if funct2 == 1:
                return enc_i(0x400 | shamt, rs1_short, 5, rs1_short, 0x13)
            if funct2 == 2:
                return enc_i(imm6, rs1_short, 7, rs1_short, 0x13)
            op = bits(c, 6, 5)
            if bits(c, 12, 12) == 0:
                funct7, alu3 = [(0x20, 0), (0, 4), (0, 6), (0, 7)][op]
                return enc_r(funct7, rs2_short, rs1_short, alu3, rs1_short, 0x33)
            if op < 2:
                funct7 = 0x20 if op == 0 else 0
                return enc_r(funct7, rs2_short, rs1_short, 0, rs1_short, 0x3B)
        if funct3 == 5:
            offset = sext((bits(c, 12, 12) << 11) | (bits(c, 11, 11) << 4) | (bits(c, 10, 9) << 8)
                          | (bits(c, 8, 8) << 10) | (bits(c, 7, 7) << 6) | (bits(c, 6, 6) << 7)
                          | (bits(c, 5, 3) << 1) | (bits(c, 2, 2) << 5), 12)
            return enc_j(offset, 0)
        if funct3 in (6, 7):
            offset = sext((bits(c, 12, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6)
                          | (bits(c, 4, 3) << 1) | (bits(c, 2, 2) << 5), 9)
            return enc_b(offset, 0, rs1_short, funct3 - 6)

    elif quadrant == 2:
        uimm_dsp = (bits(c, 12, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6)
        uimm_wsp = (bits(c, 12, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6)
        uimm_dss = (bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6)
        uimm_wss = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6)
        if funct3 == 0:
            return enc_i(shamt, rd_full, 1, rd_full, 0x13)
        if funct3 == 1:
            return enc_i(uimm_dsp, 2, 3, rd_full, 0x07)
        if funct3 == 2:
            return enc_i(uimm_wsp, 2, 2, rd_full, 0x03)
        if funct3 == 3:
            return enc_i(uimm_dsp, 2, 3, rd_full, 0x03)
        if funct3 == 4:
            if bits(c, 12, 12) == 0:
                if rs2_full == 0:
                    return enc_i(0, rd_full, 0, 0, 0x67)
                return enc_r(0, rs2_full, 0, 0, rd_full, 0x33)
            if rs2_full == 0:
                if rd_full == 0:
                    return 0x00100073
                return enc_i(0, rd_full, 0, 1, 0x67)
            return enc_r(0, rs2_full, rd_full, 0, rd_full, 0x33)
        if funct3 == 5:
            return enc_s(uimm_dss, rs2_full, 2, 3, 0x27)
        if funct3 == 6:
            return enc_s(uimm_wss, rs2_full, 2, 2, 0x23)
        if funct3 == 7:
            return enc_s(uimm_dss, rs2_full, 2, 3, 0x23)

    raise ValueError(f"unsupported compressed instruction 0x{c:04x}")


def access_kind(insn):
    opcode = insn & 0x7F
    if opcode in (0x03, 0x07):
        return "L"
    if opcode in (0x23, 0x27):
        return "S"
    if opcode == 0x2F:
        # lr is a load, sc a store, every other AMO both
        funct5 = insn >> 27
        if funct5 == 0x02:
            return "L"
        if funct5 == 0x03:
            return "S"
        return "A"
    return "I"


def access_size(insn):
    return 1 << (bits(insn, 14, 12) & 3)


def convert(log, out, stop_marker):
    out.write("# cpf-trace 1\n")
    out.write("# kind pc insn priv rd value addr data size\n")
    count = 0
    for line in log:
        match = LINE_RE.match(line)
        if not match:
            continue
        priv = int(match.group(1))
        pc = int(match.group(2), 16)
        raw = int(match.group(3), 16)
        insn = raw if (raw & 3) == 3 else expand_rvc(raw)
        tokens = match.group(4).split()

        rd = "-"
        value = "-"
        addrs = []
        data = "-"
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if token == "mem":
                addrs.append(int(tokens[index + 1], 16))
                index += 2
                if index < len(tokens) and tokens[index].startswith("0x"):
                    data = f"{int(tokens[index], 16):016x}"
                    index += 1
                continue
            if re.fullmatch(r"[xf]\d+", token) and rd == "-":
                rd = token
                value = f"{int(tokens[index + 1], 16) & (2**64 - 1):016x}"
            index += 2

        if (insn & MARKER_MASK) == MARKER_MATCH and insn >> 20:
            marker = insn >> 20
            out.write(f"R {pc:016x} {insn:08x} {priv} - {marker:016x} - - -\n")
            count += 1
            if marker == stop_marker:
                break
            continue

        kind = access_kind(insn)
        if kind == "I" or not addrs:
            kind = "I"
            addr = "-"
            size = "-"
            data = "-"
        else:
            addr = f"{addrs[0]:016x}"
            size = str(access_size(insn))
            if kind == "L":
                data = "-"
        out.write(f"{kind} {pc:016x} {insn:08x} {priv} {rd} {value} {addr} {data} {size}\n")
        count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="Spike commit log")
    parser.add_argument("trace", help="trace file to write")
    parser.add_argument("--stop-marker", type=int, default=3,
                        help="marker number after which the trace ends")
    args = parser.parse_args()
    with open(args.log) as log, open(args.trace, "w") as out:
        count = convert(log, out, args.stop_marker)
    if count == 0:
        sys.exit(f"spike_trace: no committed instruction in {args.log}")


if __name__ == "__main__":
    main()
