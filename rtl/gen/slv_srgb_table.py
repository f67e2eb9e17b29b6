#!/usr/bin/env python3
# =============================================================================
# slv_srgb_table.py : writes the sRGB decode table of the filter
# =============================================================================

import pathlib

FRAC_BITS = 18
CODES = 256


def decode(code):
    value = code / 255.0
    if value <= 0.04045:
        return value / 12.92
    return ((value + 0.055) / 1.055) ** 2.4


def main():
    width = FRAC_BITS + 1
    rows = []
    for code in range(CODES):
        linear = int(decode(code) * (1 << FRAC_BITS) + 0.5)
        rows.append(f"      8'd{code:<3d} : srgb_filter_linear = {width}'d{linear};")

    text = f"""// =============================================================================
// slv_srgb_table.sv : sRGB decode table, written by gen/slv_srgb_table.py
// =============================================================================

module slv_srgb_table
  import slv_pkg::*;
(
    input  logic [                7:0] filter_srgb_code,
    output logic [FILTER_LINEAR_W-1:0] srgb_filter_linear
);

  always_comb begin
    case (filter_srgb_code)
{chr(10).join(rows)}
      default : srgb_filter_linear = '0;
    endcase
  end

endmodule
"""
    out = pathlib.Path(__file__).resolve().parent.parent / "slv_srgb_table.sv"
    out.write_text(text)


if __name__ == "__main__":
    main()
