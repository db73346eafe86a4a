#!/usr/bin/env python3
# =============================================================================
# fu_jet_trig.py
# Writes the jet engine octant cosine and sine table module
# =============================================================================

import math
import pathlib

ENTRIES = 361
OCTANT_ENTRIES = 181
INDEX_BITS = 8
VALUE_BITS = 16
PIECE_BITS = 5
ONE = 32768
STEPS_PER_HALF_TURN = 720
OUTPUT = pathlib.Path(__file__).resolve().parent.parent / "fu_jet_trig_table.v"


def trig(index):
    value = ONE * math.cos(index * math.pi / STEPS_PER_HALF_TURN)
    # No entry lies near a half, so floating point decides every rounding,
    # and no entry is negative, so halves away from zero round up.
    assert value > -0.5 and abs(value % 1 - 0.5) > 1e-6
    return math.floor(value + 0.5)


def main():
    values = [trig(index) for index in range(ENTRIES)]
    assert values[0] == 32768 and values[180] == 23170 and values[360] == 0
    assert min(values) >= 0 and max(values) < (1 << VALUE_BITS)
    # Entry k of the octant holds TRIG[k] and TRIG[360 - k], the cosine and
    # sine of k phi steps, so every entry of TRIG is in the octant.
    octant = [(values[index], values[ENTRIES - 1 - index]) for index in range(OCTANT_ENTRIES)]
    assert {value for pair in octant for value in pair} == set(values)
    assert OCTANT_ENTRIES <= (1 << INDEX_BITS)
    index_msb = INDEX_BITS - 1
    value_msb = VALUE_BITS - 1
    piece_msb = PIECE_BITS - 1
    select_bits = INDEX_BITS - PIECE_BITS
    pieces = (OCTANT_ENTRIES + (1 << PIECE_BITS) - 1) >> PIECE_BITS
    zero = f"{VALUE_BITS}'d0"
    lines = [
        "// =============================================================================",
        "// fu_jet_trig_table.v",
        "// Octant cosine and sine table, written by rtl/gen/fu_jet_trig.py",
        "// =============================================================================",
        "",
        "module fu_jet_trig_table (",
        f"    input  wire [ {index_msb}:0] trig_index,",
        f"    output reg  [{value_msb}:0] trig_cosine,",
        f"    output reg  [{value_msb}:0] trig_sine",
        ");",
        "",
        "  always @(*) begin",
        f"    case (trig_index[{index_msb}:{PIECE_BITS}])",
    ]
    # Pieces of 32 entries keep every constant array that synthesis infers
    # small. Indices above 180 read zero.
    for piece in range(pieces):
        lines.append(f"      {select_bits}'d{piece}: begin")
        lines.append(f"        case (trig_index[{piece_msb}:0])")
        for low in range(1 << PIECE_BITS):
            index = (piece << PIECE_BITS) + low
            if index >= OCTANT_ENTRIES:
                break
            cosine, sine = octant[index]
            lines.append(
                f"          {PIECE_BITS}'d{low}: {{trig_cosine, trig_sine}} = "
                f"{{{VALUE_BITS}'d{cosine}, {VALUE_BITS}'d{sine}}};"
            )
        lines += [
            f"          default: {{trig_cosine, trig_sine}} = {{{zero}, {zero}}};",
            "        endcase",
            "      end",
        ]
    lines += [
        f"      default: {{trig_cosine, trig_sine}} = {{{zero}, {zero}}};",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    OUTPUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
