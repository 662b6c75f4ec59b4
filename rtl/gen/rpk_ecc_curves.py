#!/usr/bin/env python3
"""Writes rtl/rpk_ecc_curves.v, the curve constant table of the ECC complex.

Run from the repository root, or give the output path with --out.
"""

import argparse
import os
import sys

WORD_W = 64
QUAD_WORDS = 4
QUADS = 3
TABLE_WORDS = 12
COLUMNS = 100

# field words per curve, and the curve codes of RPK_CURVE_*
CURVE_WORDS = {1: 4, 2: 6, 3: 9, 4: 4}

# words of the ladder's scalar, whose bit above the top word is always set
LADDER_WORDS = {1: 5, 2: 8, 3: 10, 4: 9}
CURVE_NAMES = {1: "P256", 2: "P384", 3: "P521", 4: "X25519"}
CURVE_MACROS = {
    1: "`RPK_CURVE_P256",
    2: "`RPK_CURVE_P384",
    3: "`RPK_CURVE_P521",
    4: "`RPK_CURVE_X25519",
}

# constant indices of RPK_EK_*, in code order
INDEX_NAMES = [
    "P",
    "N",
    "B_M",
    "GX",
    "PAD",
    "R2P",
    "R2N",
    "ONEP",
    "ONEN",
    "WP",
    "WN",
    "PM2",
    "FOLD",
    "BLIND",
    "GX_M",
    "GY_M",
]

# NIST curves, from Digital Signature Standard (FIPS 186-4), appendix D.1.2,
# and Recommendations for Discrete Logarithm-based Cryptography: Elliptic
# Curve Domain Parameters (SP 800-186), section 3.2.1
NIST = {
    1: {
        "p": 0xFFFFFFFF_00000001_00000000_00000000_00000000_FFFFFFFF_FFFFFFFF_FFFFFFFF,
        "n": 0xFFFFFFFF_00000000_FFFFFFFF_FFFFFFFF_BCE6FAAD_A7179E84_F3B9CAC2_FC632551,
        "b": 0x5AC635D8_AA3A93E7_B3EBBD55_769886BC_651D06B0_CC53B0F6_3BCE3C3E_27D2604B,
        "gx": 0x6B17D1F2_E12C4247_F8BCE6E5_63A440F2_77037D81_2DEB33A0_F4A13945_D898C296,
        "gy": 0x4FE342E2_FE1A7F9B_8EE7EB4A_7C0F9E16_2BCE3357_6B315ECE_CBB64068_37BF51F5,
    },
    2: {
        "p": 0xFFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFE_FFFFFFFF_00000000_00000000_FFFFFFFF,
        "n": 0xFFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_C7634D81_F4372DDF_581A0DB2_48B0A77A_ECEC196A_CCC52973,
        "b": 0xB3312FA7_E23EE7E4_988E056B_E3F82D19_181D9C6E_FE814112_0314088F_5013875A_C656398D_8A2ED19D_2A85C8ED_D3EC2AEF,
        "gx": 0xAA87CA22_BE8B0537_8EB1C71E_F320AD74_6E1D3B62_8BA79B98_59F741E0_82542A38_5502F25D_BF55296C_3A545E38_72760AB7,
        "gy": 0x3617DE4A_96262C6F_5D9E98BF_9292DC29_F8F41DBD_289A147C_E9DA3113_B5F0B8C0_0A60B1CE_1D7E819D_7A431D7C_90EA0E5F,
    },
    3: {
        "p": 0x01FF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF,
        "n": 0x01FF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFFA_51868783_BF2F966B_7FCC0148_F709A5D0_3BB5C9B8_899C47AE_BB6FB71E_91386409,
        "b": 0x0051_953EB961_8E1C9A1F_929A21A0_B68540EE_A2DA725B_99B315F3_B8B48991_8EF109E1_56193951_EC7E937B_1652C0BD_3BB1BF07_3573DF88_3D2C34F1_EF451FD4_6B503F00,
        "gx": 0x00C6_858E06B7_0404E9CD_9E3ECB66_2395B442_9C648139_053FB521_F828AF60_6B4D3DBA_A14B5E77_EFE75928_FE1DC127_A2FFA8DE_3348B3C1_856A429B_F97E7E31_C2E5BD66,
        "gy": 0x0118_39296A78_9A3BC004_5C8A5FB4_2C7D1BD9_98F54449_579B4468_17AFBD17_273E662C_97EE7299_5EF42640_C550B901_3FAD0761_353C7086_A272C240_88BE9476_9FD16650,
    },
}

# Curve25519, from Elliptic Curves for Security (RFC 7748), section 4.1
X25519_P = 2**255 - 19
X25519_L = 2**252 + 27742317777372353535851937790883648493
X25519_A = 486662
X25519_A24 = (X25519_A - 2) // 4
X25519_U = 9

SMALL_PRIMES = [2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47, 53, 59, 61, 67, 71]


def is_probable_prime(value):
    if value < 2:
        return False
    for prime in SMALL_PRIMES:
        if value % prime == 0:
            return value == prime
    odd = value - 1
    shifts = 0
    while odd % 2 == 0:
        odd //= 2
        shifts += 1
    for base in SMALL_PRIMES:
        x = pow(base, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(shifts - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def fail(message):
    sys.exit("rpk_ecc_curves.py: " + message)


def curve_constants(curve):
    words = CURVE_WORDS[curve]
    r = 1 << (WORD_W * words)
    mask = (1 << WORD_W) - 1
    if curve in NIST:
        nist = NIST[curve]
        p, n, b, gx, gy = nist["p"], nist["n"], nist["b"], nist["gx"], nist["gy"]
        if (gy * gy - (gx**3 - 3 * gx + b)) % p != 0:
            fail("the base point of curve %d is not on the curve" % curve)
        blind = n
        b_m = b * r % p
    else:
        p, n = X25519_P, X25519_L
        gx, gy = X25519_U, 0
        rhs = (gx**3 + X25519_A * gx * gx + gx) % p
        if pow(rhs, (p - 1) // 2, p) != 1:
            fail("u = 9 is not on Curve25519")

        # the twist order is 2p + 2 - 8l, and 4 l' with l' prime
        twist = 2 * p + 2 - 8 * n
        if twist % 4 != 0:
            fail("the twist order is not a multiple of 4")
        twist_prime = twist // 4
        if not is_probable_prime(n) or not is_probable_prime(twist_prime):
            fail("l or l' of Curve25519 failed the Miller-Rabin test")
        blind = 8 * n * twist_prime
        b_m = X25519_A24 * r % p

    # pad + 2^L is the least multiple of blind at or above 2^L, so that d + r blind + pad
    # lies in [0, 2^L) for every d below blind and every 64-bit r
    ladder_bits = WORD_W * LADDER_WORDS[curve]
    pad = -(1 << ladder_bits) % blind
    if (blind << WORD_W) + pad >= 1 << ladder_bits:
        fail("the blinded scalar of curve %d does not fit the ladder" % curve)

    for name, value in (("p", p), ("n", n)):
        if not is_probable_prime(value):
            fail("%s of curve %d failed the Miller-Rabin test" % (name, curve))
        if value >= r:
            fail("%s of curve %d does not fit its words" % (name, curve))

    fold = nonce_fold(n, words) if curve in NIST else 0

    values = {
        "P": p,
        "N": n,
        "B_M": b_m,
        "GX": gx,
        "PAD": pad,
        "R2P": r * r % p,
        "R2N": r * r % n,
        "ONEP": r % p,
        "ONEN": r % n,
        "WP": -pow(p, -1, 1 << WORD_W) & mask,
        "WN": -pow(n, -1, 1 << WORD_W) & mask,
        "PM2": p - 2,
        "FOLD": fold,
        "BLIND": blind,
        "GX_M": gx * r % p,
        "GY_M": gy * r % p,
    }
    for name, value in values.items():
        if value >> (WORD_W * TABLE_WORDS):
            fail("%s of curve %d is wider than the table" % (name, curve))
    return values


def nonce_fold(n, words):
    """F = 2^(64m) mod (n - 1) in the low m words and 2^s in word m.

    The nonce reduction folds the top word of c with F until c fits m words, takes
    q = floor(c / 2^b) for the b-bit n - 1 as the top word of c 2^s with s = 64m - b,
    subtracts q (n - 1) and ends with one subtraction of n - 1 when it fits.
    """
    modulus = n - 1
    r = 1 << (WORD_W * words)
    fold = r % modulus
    shift = WORD_W * words - modulus.bit_length()
    if fold.bit_length() > WORD_W * words or shift >= WORD_W:
        fail("the fold constant does not fit its words")
    return fold | (1 << shift) << (WORD_W * words)


def fold_passes(n, words):
    """Passes of the fold that bring every c of m + 1 words below 2^(64m)."""
    modulus = n - 1
    r = 1 << (WORD_W * words)
    fold = r % modulus
    bound = (r << WORD_W) - 1
    passes = 0
    while bound >= r:
        # lo + hi F is largest with lo = r - 1 below the top hi, or at the top hi itself
        top = bound // r
        bound = max(r - 1 + (top - 1) * fold, bound - top * r + top * fold)
        passes += 1
        if passes > 8:
            fail("the fold does not converge")
    if passes < 2:
        fail("the nonce fold runs at least twice")

    # q = floor(c / 2^b), c - q (n - 1) < 2^b + q (2^b - n + 1), then one subtraction
    b = modulus.bit_length()
    top = bound >> b
    rest = min(bound, (1 << b) - 1)
    if rest + top * ((1 << b) - modulus) >= 2 * modulus:
        fail("one subtraction does not finish the nonce reduction")
    return passes


# inversion chains: modes of a round, and the file registers of the two tables (x, the
# odd powers x^3 .. x^(2^w - 1), then x^2), as the microcode reserves them
CHAIN_IDLE = 0
CHAIN_SQUARE = 1
CHAIN_MUL = 2
CHAIN_START = 3
CHAIN_REGS = {"p": list(range(6, 15)), "n": list(range(18, 27))}
CHAIN_WINDOWS = (3, 4)
CHAIN_OP_W = 13
CAPTURE_EXTRA = 3
PRODUCT_CYCLES = 34


def window_chain(exponent, window, regs):
    """Rounds (mode, source, capture, destination) that raise x in regs[0] to exponent."""
    bits = bin(exponent)[2:]
    digits = []
    zeros = 0
    index = 0
    while index < len(bits):
        if bits[index] == "0":
            zeros += 1
            index += 1
            continue
        end = min(index + window, len(bits))
        while bits[end - 1] == "0":
            end -= 1
        digits.append((zeros + end - index, int(bits[index:end], 2)))
        zeros = 0
        index = end
    trailing = zeros

    top = max(digit for _, digit in digits)
    odd = (top + 1) // 2
    if odd + 1 > len(regs):
        return None
    square = regs[-1]

    def slot(digit):
        return regs[(digit - 1) // 2]

    rounds = [(CHAIN_SQUARE, 0, 1, square)]
    held = 2
    for power in range(1, odd):
        source = regs[0] if power == 1 else square
        rounds.append((CHAIN_MUL, source, 1, regs[power]))
        held = 2 * power + 1

    # the first window starts the main part, by a restart when the product holds another power
    first = digits[0][1]
    restarted = held != first
    squares = [count for count, _ in digits[1:]] + [trailing]
    for number, count in enumerate(squares):
        for step in range(count):
            if restarted and number == 0 and step == 0:
                rounds.append((CHAIN_START, slot(first), 0, 0))
            else:
                rounds.append((CHAIN_SQUARE, 0, 0, 0))
        if number + 1 < len(digits):
            rounds.append((CHAIN_MUL, slot(digits[number + 1][1]), 0, 0))
    return rounds


def chain_exponent(rounds, regs):
    """Exponent that the rounds leave in the product, and a hazard found on the way."""
    table = {regs[0]: 1}
    power = 1
    captured = None
    for mode, source, capture, target in rounds:
        if mode in (CHAIN_MUL, CHAIN_START):
            # a loaded register must be written two rounds before its load
            if source == captured or source not in table:
                return None
        if mode == CHAIN_SQUARE:
            power *= 2
        elif mode == CHAIN_MUL:
            power += table[source]
        elif mode == CHAIN_START:
            power = 2 * table[source]
        captured = target if capture else None
        if capture:
            table[target] = power
    return power


def inversion_chain(exponent, regs):
    best = None
    for window in CHAIN_WINDOWS:
        rounds = window_chain(exponent, window, regs)
        if rounds is None:
            continue
        if chain_exponent(rounds, regs) != exponent:
            fail("the chain of window %d does not give its exponent" % window)
        cost = len(rounds) * PRODUCT_CYCLES + CAPTURE_EXTRA * sum(r[2] for r in rounds)
        if best is None or cost < best[0]:
            best = (cost, rounds)
    if best is None:
        fail("no inversion chain fits its registers")
    return best[1]


def chain_rounds(curve):
    values = curve_constants(curve)
    chains = {"p": inversion_chain(values["P"] - 2, CHAIN_REGS["p"])}
    if curve in NIST:
        chains["n"] = inversion_chain(values["N"] - 2, CHAIN_REGS["n"])
    return chains


def chain_word(chains, number):
    word = 0
    for shift, name in ((0, "p"), (CHAIN_OP_W, "n")):
        rounds = chains.get(name, [])
        mode, source, capture, target = rounds[number] if number < len(rounds) else (0, 0, 0, 0)
        op = mode | source << 2 | capture << 7 | target << 8
        word |= op << shift
    return word


def hex_literal(value):
    digits = "%x" % value
    groups = []
    while digits:
        groups.insert(0, digits[-16:])
        digits = digits[:-16]
    return "%d'h%s" % (WORD_W * TABLE_WORDS, "_".join(groups))


def render():
    lines = []
    out = lines.append
    out("// generated by rtl/gen/rpk_ecc_curves.py, do not edit")
    out('`include "rpk_defs.vh"')
    out("")
    out("module rpk_ecc_curves (")
    ports = [
        ("input", "wire", "clk", None),
        ("input", "wire", "quad_curve", "`RPK_CLASS_W-1:0"),
        ("input", "wire", "quad_k", "`RPK_EK_W-1:0"),
        ("input", "wire", "quad_index", "1:0"),
        ("output", "wire", "quad_data", "`RPK_WIDE_W-1:0"),
        ("input", "wire", "chain_curve", "`RPK_CLASS_W-1:0"),
        ("input", "wire", "chain_round", "`RPK_ECNT_W-1:0"),
        ("output", "wire", "chain_data", "`RPK_ECH_W-1:0"),
        ("output", "wire", "chain_last_p", "`RPK_ECNT_W-1:0"),
        ("output", "wire", "chain_last_n", "`RPK_ECNT_W-1:0"),
        ("output", "wire", "chain_last_pn", "`RPK_ECNT_W-1:0"),
        ("output", "wire", "fold_last", "`RPK_ECNT_W-1:0"),
    ]
    range_w = max(len(rng) for _, _, _, rng in ports if rng)
    for number, (direction, kind, name, rng) in enumerate(ports):
        dims = "[%s]" % rng.rjust(range_w) if rng else " " * (range_w + 2)
        comma = "," if number < len(ports) - 1 else ""
        out("    %s %s %s %s%s" % (direction.ljust(6), kind, dims, name, comma))
    out(");")
    out("")
    out("  localparam WORD_W = `RPK_WORD_W;")
    out("  localparam QUAD_W = `RPK_WIDE_W;")
    out("  localparam CONST_W = %d * WORD_W;" % TABLE_WORDS)
    out("  localparam CHAIN_W = `RPK_ECH_W;")
    out("  localparam CNT_W = `RPK_ECNT_W;")
    out("")

    for curve in sorted(CURVE_WORDS):
        values = curve_constants(curve)
        out("  // %s" % CURVE_NAMES[curve].lower())
        for name in INDEX_NAMES:
            head = "  localparam [CONST_W-1:0] %s_%s =" % (CURVE_NAMES[curve], name)
            literal = hex_literal(values[name])
            if len(head) + len(literal) + 2 <= COLUMNS:
                out("%s %s;" % (head, literal))
            else:
                out(head)
                out("      %s;" % literal)
        out("")

    out("  function automatic [CONST_W-1:0] constant_of;")
    out("    input [`RPK_CLASS_W-1:0] curve;")
    out("    input [`RPK_EK_W-1:0] k;")
    out("    begin")
    out("      case (curve)")
    for curve in sorted(CURVE_WORDS):
        out("        %s: begin" % CURVE_MACROS[curve])
        out("          case (k)")
        for name in INDEX_NAMES:
            out("            `RPK_EK_%s: constant_of = %s_%s;" % (name, CURVE_NAMES[curve], name))
        out("            default: constant_of = {CONST_W{1'b0}};")
        out("          endcase")
        out("        end")
    out("        default: constant_of = {CONST_W{1'b0}};")
    out("      endcase")
    out("    end")
    out("  endfunction")
    out("")

    out("  // rounds of the inversion chains, p - 2 in the low op and n - 2 in the high one;")
    out("  // rounds that are not listed square on both")
    out("  function automatic [CHAIN_W-1:0] chain_of;")
    out("    input [`RPK_CLASS_W-1:0] curve;")
    out("    input [`RPK_ECNT_W-1:0] round;")
    out("    begin")
    out("      case (curve)")
    lasts = {}
    for curve in sorted(CURVE_WORDS):
        chains = chain_rounds(curve)
        length = max(len(rounds) for rounds in chains.values())
        squares = chain_word({"p": [(CHAIN_SQUARE, 0, 0, 0)], "n": [(CHAIN_SQUARE, 0, 0, 0)]}, 0)
        out("        %s: begin" % CURVE_MACROS[curve])
        out("          case (round)")
        for number in range(length):
            word = chain_word(chains, number)
            if word != squares:
                out("            10'd%03d: chain_of = %d'h%07x;" % (number, 2 * CHAIN_OP_W, word))
        out("            default: chain_of = %d'h%07x;" % (2 * CHAIN_OP_W, squares))
        out("          endcase")
        out("        end")
        values = curve_constants(curve)
        last_p = len(chains["p"]) - 1
        last_n = len(chains["n"]) - 1 if "n" in chains else 0
        passes = fold_passes(values["N"], CURVE_WORDS[curve]) if curve in NIST else 2
        # the first fold runs ahead of the loop
        lasts[curve] = (last_p, last_n, max(last_p, last_n), passes - 2)
    out("        default: chain_of = {CHAIN_W{1'b0}};")
    out("      endcase")
    out("    end")
    out("  endfunction")
    out("")

    out("  reg  [ QUAD_W-1:0] quad_data_reg;")
    out("  reg  [ QUAD_W-1:0] quad_data_next;")
    out("  reg  [CHAIN_W-1:0] chain_data_reg;")
    out("  reg  [  CNT_W-1:0] last_p;")
    out("  reg  [  CNT_W-1:0] last_n;")
    out("  reg  [  CNT_W-1:0] last_pn;")
    out("  reg  [  CNT_W-1:0] last_fold;")
    out("")
    out("  wire [CONST_W-1:0] quad_value = constant_of(quad_curve, quad_k);")
    out("")
    out("  // quad select")
    out("  always @(*) begin")
    out("    case (quad_index)")
    for quad in range(QUADS):
        out("      2'd%d: quad_data_next = quad_value[%d*QUAD_W+:QUAD_W];" % (quad, quad))
    out("      default: quad_data_next = {QUAD_W{1'b0}};")
    out("    endcase")
    out("  end")
    out("")
    out("  // last rounds of the chains and last pass of the nonce fold's loop")
    out("  always @(*) begin")
    out("    case (chain_curve)")
    for curve in sorted(CURVE_WORDS):
        out("      %s: begin" % CURVE_MACROS[curve])
        for name, value in zip(("last_p", "last_n", "last_pn", "last_fold"), lasts[curve]):
            out("        %s = 10'd%d;" % (name.ljust(9), value))
        out("      end")
    out("      default: begin")
    for name in ("last_p", "last_n", "last_pn", "last_fold"):
        out("        %s = {CNT_W{1'b0}};" % name.ljust(9))
    out("      end")
    out("    endcase")
    out("  end")
    out("")
    out("  always @(posedge clk) begin")
    out("    quad_data_reg  <= quad_data_next;")
    out("    chain_data_reg <= chain_of(chain_curve, chain_round);")
    out("  end")
    out("")
    out("  assign quad_data = quad_data_reg;")
    out("  assign chain_data = chain_data_reg;")
    out("  assign chain_last_p = last_p;")
    out("  assign chain_last_n = last_n;")
    out("  assign chain_last_pn = last_pn;")
    out("  assign fold_last = last_fold;")
    out("")
    out("endmodule")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join("rtl", "rpk_ecc_curves.v"))
    args = parser.parse_args()
    text = "\n".join(render()) + "\n"
    with open(args.out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
