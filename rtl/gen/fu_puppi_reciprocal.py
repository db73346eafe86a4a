#!/usr/bin/env python3
# =============================================================================
# fu_puppi_reciprocal.py
# Writes the PUPPI reciprocal table module
# =============================================================================

import pathlib

MANTISSA_BITS = 5
FIRST_EXPONENT = 5
LAST_EXPONENT = 13
ENTRIES = (LAST_EXPONENT - FIRST_EXPONENT + 1) << MANTISSA_BITS
OUTPUT = pathlib.Path(__file__).resolve().parent.parent / "fu_puppi_reciprocal.v"


def reciprocal(index):
    shift = index >> MANTISSA_BITS
    mantissa = index & ((1 << MANTISSA_BITS) - 1)
    low = (32 + mantissa) << shift
    width = 1 << shift
    centre_twice = 2 * low + width - 1
    return ((1 << 22) + centre_twice) // (2 * centre_twice)


def main():
    values = [reciprocal(index) for index in range(ENTRIES)]
    assert max(values) < (1 << 16)
    lines = [
        "// =============================================================================",
        "// fu_puppi_reciprocal.v",
        "// dR2 reciprocal table, written by rtl/gen/fu_puppi_reciprocal.py",
        "// =============================================================================",
        "",
        "module fu_puppi_reciprocal (",
        "    input  wire [ 8:0] reciprocal_index,",
        "    output reg  [15:0] reciprocal_value",
        ");",
        "",
        "  always @(*) begin",
        "    case (reciprocal_index[8:5])",
    ]
    # One 32-entry case per exponent keeps each constant array that
    # synthesis infers under the flow's memory size limit.
    groups = ENTRIES >> MANTISSA_BITS
    for group in range(groups):
        lines.append(f"      4'd{group}: begin")
        lines.append(f"        case (reciprocal_index[{MANTISSA_BITS - 1}:0])")
        for mantissa in range(1 << MANTISSA_BITS):
            value = values[(group << MANTISSA_BITS) + mantissa]
            lines.append(f"          5'd{mantissa}: reciprocal_value = 16'd{value};")
        lines += [
            "          default: reciprocal_value = 16'd0;",
            "        endcase",
            "      end",
        ]
    lines += [
        "      default: reciprocal_value = 16'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    OUTPUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
