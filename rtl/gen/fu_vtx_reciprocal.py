#!/usr/bin/env python3
# =============================================================================
# fu_vtx_reciprocal.py
# Writes the vertex centroid reciprocal table module
# =============================================================================

import pathlib

INDEX_BITS = 8
VALUE_BITS = 15
PIECE_BITS = 5
ENTRIES = 1 << INDEX_BITS
OUTPUT = pathlib.Path(__file__).resolve().parent.parent / "fu_vtx_reciprocal.v"


def reciprocal(index):
    # floor(2^24 / (2i + 513) + 0.5) in integers
    divisor = 2 * index + 513
    return (2 * (1 << 24) + divisor) // (2 * divisor)


def main():
    values = [reciprocal(index) for index in range(ENTRIES)]
    assert values[0] == 32704 and values[-1] == 16400
    assert max(values) < (1 << VALUE_BITS)
    index_msb = INDEX_BITS - 1
    value_msb = VALUE_BITS - 1
    piece_msb = PIECE_BITS - 1
    select_bits = INDEX_BITS - PIECE_BITS
    lines = [
        "// =============================================================================",
        "// fu_vtx_reciprocal.v",
        "// Centroid reciprocal table, written by rtl/gen/fu_vtx_reciprocal.py",
        "// =============================================================================",
        "",
        "module fu_vtx_reciprocal (",
        f"    input  wire [ {index_msb}:0] reciprocal_index,",
        f"    output reg  [{value_msb}:0] reciprocal_value",
        ");",
        "",
        "  always @(*) begin",
        f"    case (reciprocal_index[{index_msb}:{PIECE_BITS}])",
    ]
    # Eight 32-entry pieces, as in the correlator's table, keep every
    # constant array that synthesis infers small.
    for piece in range(ENTRIES >> PIECE_BITS):
        lines.append(f"      {select_bits}'d{piece}: begin")
        lines.append(f"        case (reciprocal_index[{piece_msb}:0])")
        for low in range(1 << PIECE_BITS):
            value = values[(piece << PIECE_BITS) + low]
            lines.append(
                f"          {PIECE_BITS}'d{low}: reciprocal_value = {VALUE_BITS}'d{value};"
            )
        lines += [
            f"          default: reciprocal_value = {VALUE_BITS}'d0;",
            "        endcase",
            "      end",
        ]
    lines += [
        f"      default: reciprocal_value = {VALUE_BITS}'d0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    OUTPUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
