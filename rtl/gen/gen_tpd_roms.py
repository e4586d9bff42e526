#!/usr/bin/env python3
# =============================================================================
# gen_tpd_roms.py : writes the GF(2^m) tables of the pattern decoder
# =============================================================================
"""Writes the field tables of the pattern decoder into rtl/.

pz_tpd_hcol_rom.sv and pz_tpd_locate_rom.sv serve every code. The tables of
the double-error-correcting codes go to pz_tpd_h3col_rom.sv,
pz_tpd_invcube_rom.sv, pz_tpd_root_rom.sv and pz_bch2_pkg.sv, after each is
checked against the galois library. The field polynomials are read from
rtl/pz_pkg.sv. Run from the repository root with verible-verilog-format on
the PATH, which formats every file written.
"""

import re
import subprocess
import sys
from pathlib import Path

import galois

PACKAGE = Path("rtl/pz_pkg.sv")
M_MIN = 5
M_MAX = 8
POS_W = 8


# -----------------------------------------------------------------------------
# Field
# -----------------------------------------------------------------------------

def polynomials():
    text = PACKAGE.read_text()
    found = {int(m): int(value, 16)
             for m, value in re.findall(r"POLY_M(\d)\s*=\s*8'h([0-9A-Fa-f]+)", text)}
    missing = [m for m in range(M_MIN, M_MAX + 1) if m not in found]
    if missing:
        sys.exit(f"{PACKAGE}: no polynomial for m = {missing}")
    return found


def powers(m, low_terms):
    """a^e for e = 0 .. 2^m - 2."""
    full = (1 << m) | low_terms
    value, table = 1, []
    for _ in range((1 << m) - 1):
        table.append(value)
        value <<= 1
        if value >> m:
            value ^= full
    if len(set(table)) != (1 << m) - 1:
        sys.exit(f"polynomial 0x{full:x} is not primitive")
    return table


def hcol_table(m, low_terms):
    """Column of H at code position j: a^(n-2-j), and 0 at j = n-1."""
    n = 1 << m
    alog = powers(m, low_terms)
    return [alog[n - 2 - j] for j in range(n - 1)] + [0]


def locate_table(m, low_terms):
    """Code position located by syndrome S: n-2-log(S), and n-1 for S = 0."""
    n = 1 << m
    log = {value: e for e, value in enumerate(powers(m, low_terms))}
    return [n - 1] + [n - 2 - log[s] for s in range(1, n)]


def multiply(a, b, m, low_terms):
    """Shift-and-add product in GF(2^m)."""
    full = (1 << m) | low_terms
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> m:
            a ^= full
    return product


def h3col_table(m, low_terms):
    """Column of H3 at code position j: a^(3(n-2-j)), and 0 at j = n-1."""
    n = 1 << m
    alog = powers(m, low_terms)
    return [alog[3 * (n - 2 - j) % (n - 1)] for j in range(n - 1)] + [0]


def invcube_table(m, low_terms):
    """S^-3 for every syndrome S, and 0 for S = 0."""
    n = 1 << m
    alog = powers(m, low_terms)
    log = {value: e for e, value in enumerate(alog)}
    return [0] + [alog[-3 * log[s] % (n - 1)] for s in range(1, n)]


def root_tables(m, low_terms):
    """Root z of z^2 + z = c with bit 0 clear, by enumeration over z.

    Entries that no z reaches are the c of trace 1, flagged and left at 0.
    """
    n = 1 << m
    root, trace_one = [0] * n, [1] * n
    for z in range(0, n, 2):
        c = multiply(z, z, m, low_terms) ^ z
        if not trace_one[c]:
            sys.exit(f"m = {m}: two roots with bit 0 clear reach c = {c}")
        root[c], trace_one[c] = z, 0
    return root, trace_one


def root_table(m, low_terms):
    return root_tables(m, low_terms)[0]


def trace_table(m, low_terms):
    return root_tables(m, low_terms)[1]


def minimal_poly(power, m, low_terms):
    """Minimal polynomial of a^power over GF(2), bit i for x^i."""
    alog = powers(m, low_terms)
    order = (1 << m) - 1
    coefficients = [1]
    for e in sorted({power * (1 << i) % order for i in range(m)}):
        shifted = [0] + coefficients
        scaled = [multiply(alog[e], c, m, low_terms) for c in coefficients] + [0]
        coefficients = [x ^ y for x, y in zip(shifted, scaled)]
    return sum(c << i for i, c in enumerate(coefficients))


def generator_t2(m, low_terms):
    """g(x) = m1(x)*m3(x) of the double-error-correcting code."""
    m1, m3 = minimal_poly(1, m, low_terms), minimal_poly(3, m, low_terms)
    product = 0
    for i in range(m3.bit_length()):
        if m3 >> i & 1:
            product ^= m1 << i
    return product


# -----------------------------------------------------------------------------
# Checks against galois
# -----------------------------------------------------------------------------

def check_tables(m, low_terms):
    """Every t = 2 table of one m, entry by entry."""
    n = 1 << m
    field = galois.GF(2**m, irreducible_poly=(1 << m) | low_terms, compile="python-calculate")
    a = field(2)

    def fail(what):
        sys.exit(f"m = {m}: {what}")

    for j, value in enumerate(h3col_table(m, low_terms)):
        expected = 0 if j == n - 1 else int(a ** (3 * (n - 2 - j)))
        if value != expected:
            fail(f"H3 column of position {j} is {value}, not {expected}")
    for s, value in enumerate(locate_table(m, low_terms)):
        if s and a ** (n - 2 - value) != field(s):
            fail(f"syndrome {s} locates position {value}")
    for s, value in enumerate(invcube_table(m, low_terms)):
        if s and field(value) * field(s) ** 3 != 1:
            fail(f"inverse cube of {s} is {value}")
    root, trace_one = root_tables(m, low_terms)
    for c in range(n):
        trace = int(field(c).field_trace())
        if trace_one[c] != trace:
            fail(f"c = {c} has trace {trace} but flag {trace_one[c]}")
        z = field(root[c])
        if not trace_one[c] and (z * z + z != field(c) or root[c] & 1):
            fail(f"root {root[c]} of c = {c} does not solve z^2 + z = c with bit 0 clear")
    if sum(trace_one) != n // 2:
        fail(f"{sum(trace_one)} entries of trace 1, not {n // 2}")

    bch = galois.BCH(n - 1, d=5, extension_field=field)
    generator = generator_t2(m, low_terms)
    if int(bch.generator_poly) != generator or bch.k != n - 1 - 2 * m:
        fail(f"g(x) = 0x{generator:x} against galois 0x{int(bch.generator_poly):x}, "
             f"k = {bch.k}")


# -----------------------------------------------------------------------------
# SystemVerilog text
# -----------------------------------------------------------------------------

def table_block(m, select, target, width_name, width, table):
    """Constant array of one m, read at the select's low m bits.

    An array rather than a case statement, because the simulator then reads
    it as one lookup instead of a tree of branches with a coverage count on
    every entry.
    """
    name = f"{target.upper()}_M{m}"
    values = ", ".join(f"{width}'d{value}" for value in table)
    return [f"    localparam logic {vector(width_name)}{name}[{len(table)}] = '{{{values}}};",
            "",
            f"    assign {target}_m{m} = {name}[{select}[{m - 1}:0]];"]


def vector(width_name):
    return "" if width_name == "1" else f"[{width_name}-1:0] "


GENERATED_NOTE = [
    "// Generated by rtl/gen/gen_tpd_roms.py from the field polynomials of",
    "// pz_pkg. Edit the generator, not this file.",
]


def module(name, banner, select, select_doc, target, width_name, width, make_table,
           extra=None):
    """ROM of one table per m, selected by the line's code.

    ``extra`` is an optional second output (name, width name, width, table)
    read with the same select.
    """
    polys = polynomials()
    targets = [(target, width_name, width, make_table)] + ([extra] if extra else [])
    out = [
        "// " + "=" * 77,
        f"// {name}.sv : {banner}",
        "// " + "=" * 77,
        "",
        *GENERATED_NOTE,
        "",
        f"module {name}",
        "  import pz_pkg::*;",
        "#(",
        "    parameter int N_MAX = LINK_N_MAX",
        ") (",
        "    input  code_t              code,",
        f"    input  logic [{select_doc}] {select},",
    ]
    out += [f"    output logic {vector(w_name)}{t_name}," for t_name, w_name, _, _ in targets]
    out[-1] = out[-1].rstrip(",")
    out += [");", ""]
    for t_name, w_name, _, _ in targets:
        for m in range(M_MIN, M_MAX + 1):
            out.append(f"  logic {vector(w_name)}{t_name}_m{m};")
        out.append("")
    for m in range(M_MIN, M_MAX + 1):
        n = 1 << m
        out += ["  // " + "=" * 75,
                f"  // m = {m}, n = {n}",
                "  // " + "=" * 75,
                ""]
        out.append(f"  if (N_MAX >= {n}) begin : g_m{m}")
        for t_name, w_name, w, table in targets:
            out += table_block(m, select, t_name, w_name, w, table(m, polys[m]))
        out.append(f"  end else begin : g_no_m{m}")
        for t_name, _, _, _ in targets:
            out.append(f"    assign {t_name}_m{m} = '0;")
        out.append("  end")
        out.append("")
    out += ["  // " + "=" * 75,
            "  // Code select",
            "  // " + "=" * 75,
            ""]
    for t_name, _, _, _ in targets:
        out += ["  always_comb begin",
                "    case (code)",
                f"      CODE_32:  {t_name} = {t_name}_m5;",
                f"      CODE_64:  {t_name} = {t_name}_m6;",
                f"      CODE_128: {t_name} = {t_name}_m7;",
                f"      default:  {t_name} = {t_name}_m8;",
                "    endcase",
                "  end",
                ""]
    out += ["endmodule", ""]
    return "\n".join(out)


def generator_package():
    """Generator polynomials of the t = 2 codes, with the x^2m term."""
    polys = polynomials()
    out = ["// " + "=" * 77,
           "// pz_bch2_pkg.sv : generator polynomials of the t = 2 codes",
           "// " + "=" * 77,
           "",
           *GENERATED_NOTE,
           "",
           "package pz_bch2_pkg;",
           "",
           "  // g(x) = m1(x)*m3(x), bit i = coefficient of x^i",
           "  localparam int GEN2_W = 17;",
           ""]
    for m in range(M_MIN, M_MAX + 1):
        value = generator_t2(m, polys[m])
        out.append(f"  localparam logic [GEN2_W-1:0] GEN2_M{m} = 17'h{value:05X};")
    out += ["", "endpackage", ""]
    return "\n".join(out)


def main():
    polys = polynomials()
    for m in range(M_MIN, M_MAX + 1):
        check_tables(m, polys[m])

    files = {
        "rtl/pz_tpd_hcol_rom.sv": module(
            "pz_tpd_hcol_rom", "parity-check column of a code position",
            "position", "$clog2(N_MAX)-1:0", "column", "M_MAX", M_MAX, hcol_table),
        "rtl/pz_tpd_locate_rom.sv": module(
            "pz_tpd_locate_rom", "code position located by a syndrome",
            "syndrome", "$clog2(N_MAX)-1:0", "position", "POS_W", POS_W, locate_table),
        "rtl/pz_tpd_h3col_rom.sv": module(
            "pz_tpd_h3col_rom", "H3 parity-check column of a code position",
            "position", "$clog2(N_MAX)-1:0", "column", "M_MAX", M_MAX, h3col_table),
        "rtl/pz_tpd_invcube_rom.sv": module(
            "pz_tpd_invcube_rom", "inverse cube of a syndrome",
            "syndrome", "$clog2(N_MAX)-1:0", "inv_cube", "M_MAX", M_MAX, invcube_table),
        "rtl/pz_tpd_root_rom.sv": module(
            "pz_tpd_root_rom", "root of z^2 + z = c and its trace flag",
            "constant", "$clog2(N_MAX)-1:0", "root", "M_MAX", M_MAX, root_table,
            extra=("trace_one", "1", 1, trace_table)),
        "rtl/pz_bch2_pkg.sv": generator_package(),
    }
    for path, text in files.items():
        Path(path).write_text(text)
    subprocess.run(["verible-verilog-format", "--inplace", *files], check=True)


if __name__ == "__main__":
    main()
