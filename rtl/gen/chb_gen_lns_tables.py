#!/usr/bin/env python3
# ============================================================================
# chb_gen_lns_tables.py : node tables of the LNS unit
# ============================================================================
"""Writes rtl/chb_lns_tables.sv.

The interpolator works on the magnitude m = -r. Every function is split into
aligned regions of a power-of-two size, each with its own node step, and
every region keeps its own even and odd banks so that the bank width follows
the largest value in that region. The node at a region's far end is stored
again as the first node of the next region.

Stored values are sb(-m) and -db(-m) in units of 2^-13. Both are convex in m,
so each node is lowered by half the local chord sag (h^2 / 16 x f'') to centre
the interpolation error. The two co-transformation tables hold -db(r1) and
-db(r2) exactly rounded, also in units of 2^-13.
"""

import argparse
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent

NODE_FRACTION_BITS = 13
NODE_WIDTH         = 14
SEGMENT_BITS       = 6
ESSENTIAL_ZERO     = 11806 / 1024

# Region id, function, first m, size, log2 of nodes per unit of m. The unit decodes
# these regions from fixed bits of m, so a change here must be made there as well.
REGIONS = [
    (0, "sb", 0.0, 2, 4),
    (1, "sb", 2.0, 2, 3),
    (2, "sb", 4.0, 4, 2),
    (3, "sb", 8.0, 8, 1),
    (4, "db", 0.5, 0.5, 7),
    (5, "db", 1.0, 1, 5),
    (6, "db", 2.0, 2, 4),
    (7, "db", 4.0, 4, 2),
    (8, "db", 8.0, 8, 1),
]

HIGH_ENTRIES = 15
LOW_ENTRIES  = 31


# ============================================================================
# Functions of m = -r
# ============================================================================
def sb(m):
    return np.log2(1.0 + np.exp2(-m))


def sb_curvature(m):
    power = np.exp2(-m)
    return np.log(2.0) * power / (1.0 + power) ** 2


def ndb(m):
    return -np.log2(1.0 - np.exp2(-m))


def ndb_curvature(m):
    power = np.exp2(-m)
    return np.log(2.0) * power / (1.0 - power) ** 2


FUNCTIONS = {"sb": (sb, sb_curvature), "db": (ndb, ndb_curvature)}


# ============================================================================
# Tables
# ============================================================================
def region_nodes(function, start, size, step_log2):
    value, curvature = FUNCTIONS[function]
    step = 2.0 ** -step_log2
    end = min(start + size, ESSENTIAL_ZERO)
    segments = int(np.ceil((end - start) / step))
    m = start + step * np.arange(segments + 1)
    centred = value(m) - step * step * curvature(m) / 16.0
    return np.floor(centred * 2**NODE_FRACTION_BITS + 0.5).astype(np.int64)


def direct_table(points):
    return np.floor(ndb(points) * 2**NODE_FRACTION_BITS + 0.5).astype(np.int64)


def build():
    regions = []
    for region, function, start, size, step_log2 in REGIONS:
        nodes = region_nodes(function, start, size, step_log2)
        steps = -np.diff(nodes)
        # The unit takes a 9-bit slope from falling nodes
        assert steps.min() > 0 and steps.max() < 1 << 9, f"region {region} slope"
        regions.append(dict(region=region, function=function, start=start, size=size,
                            step_log2=step_log2, nodes=nodes))
    high = direct_table(np.arange(1, HIGH_ENTRIES + 1) / 32.0)
    low = direct_table(np.arange(1, LOW_ENTRIES + 1) / 1024.0)
    return regions, high, low


# ============================================================================
# SystemVerilog text
# ============================================================================
def width_of(values):
    return max(1, int(max(values)).bit_length())


def array_text(name, values):
    width = width_of(values)
    field = len(f"{width}'d{int(max(values))}")
    rows = []
    for first in range(0, len(values), 8):
        chunk = values[first:first + 8]
        rows.append("    " + ", ".join(f"{width}'d{int(v)}".rjust(field) for v in chunk))
    body = ",\n".join(rows)
    return f"  localparam logic [{width}-1:0] {name} [{len(values)}] = '{{\n{body}\n  }};\n"


def address_bits(entries):
    return max(1, int(entries - 1).bit_length())


def module_text(regions, high, low):
    rule = "// " + "=" * 76
    arrays = []
    cases = []
    for entry in regions:
        label = f"{entry['function'].upper()}{entry['region']}"
        even = entry["nodes"][0::2]
        odd = entry["nodes"][1::2]
        arrays.append(array_text(f"{label}_EVEN", even))
        arrays.append(array_text(f"{label}_ODD", odd))
        even_top = address_bits(len(even)) - 1
        odd_top = address_bits(len(odd)) - 1
        cases.append(
            f"      4'd{entry['region']}: begin\n"
            f"        even_node = {NODE_WIDTH}'({label}_EVEN[even_address[{even_top}:0]]);\n"
            f"        odd_node  = {NODE_WIDTH}'({label}_ODD[odd_address[{odd_top}:0]]);\n"
            f"      end")
    arrays.append(array_text("DB_HIGH", high))
    arrays.append(array_text("DB_LOW", low))
    high_width = width_of(high)
    low_width = width_of(low)
    array_block = "\n".join(arrays)
    case_block = "\n".join(cases)
    return f"""{rule}
// chb_lns_tables.sv : LNS node tables, generated by gen/chb_gen_lns_tables.py, do not edit
{rule}

module chb_lns_tables (
  input  logic [ 3:0] region_i,
  input  logic [ {SEGMENT_BITS - 1}:0] segment_i,
  output logic [{NODE_WIDTH - 1}:0] lower_o,
  output logic [{NODE_WIDTH - 1}:0] upper_o,
  input  logic [ 3:0] high_index_i,
  input  logic [ 4:0] low_index_i,
  output logic [{high_width - 1}:0] db_high_o,
  output logic [{low_width - 1}:0] db_low_o
);

  // verilog_format: off
{array_block}  // verilog_format: on

  logic [ {SEGMENT_BITS - 2}:0] odd_address;
  logic [ {SEGMENT_BITS - 1}:0] even_address;
  logic [{NODE_WIDTH - 1}:0] even_node;
  logic [{NODE_WIDTH - 1}:0] odd_node;
  logic [ 3:0] high_address;
  logic [ 4:0] low_address;

  // Segment i spans nodes i and i + 1, one from each bank
  assign odd_address  = segment_i[{SEGMENT_BITS - 1}:1];
  assign even_address = {{1'b0, odd_address}} + {SEGMENT_BITS}'(segment_i[0]);

  always_comb begin
    even_node = '0;
    odd_node  = '0;
    unique case (region_i)
{case_block}
      default: ;
    endcase
  end

  assign lower_o      = segment_i[0] ? odd_node : even_node;
  assign upper_o      = segment_i[0] ? even_node : odd_node;

  // Index 0 is never used, so it reads entry 0 to stay in range
  assign high_address = high_index_i == '0 ? '0 : high_index_i - 4'd1;
  assign low_address  = low_index_i == '0 ? '0 : low_index_i - 5'd1;
  assign db_high_o    = DB_HIGH[high_address];
  assign db_low_o     = DB_LOW[low_address];

endmodule
"""


def summary(regions, high, low):
    total = 0
    for entry in regions:
        nodes = entry["nodes"]
        bits = len(nodes[0::2]) * width_of(nodes[0::2]) + len(nodes[1::2]) * width_of(nodes[1::2])
        total += bits
        print(f"region {entry['region']}  {entry['function']}  m {entry['start']:>4} .. "
              f"{entry['start'] + entry['size']:>4}  step 1/{2 ** entry['step_log2']:<4} "
              f"nodes {len(nodes):>3}  bits {bits}")
    for name, table in (("DB_HIGH", high), ("DB_LOW", low)):
        bits = len(table) * width_of(table)
        total += bits
        print(f"{name:8} entries {len(table):>3}  bits {bits}")
    print(f"total bits {total}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(ROOT), help="folder that receives the .sv file")
    parser.add_argument("--summary", action="store_true", help="print the region layout")
    args = parser.parse_args()

    regions, high, low = build()
    if args.summary:
        summary(regions, high, low)
        return
    (Path(args.out) / "chb_lns_tables.sv").write_text(module_text(regions, high, low))


if __name__ == "__main__":
    main()
