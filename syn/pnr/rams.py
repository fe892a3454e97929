#!/usr/bin/env python3
"""Macro views of the large RAMs of one layout run: syn/pnr/rams.py <dir> <top> <params> <source>..."""
import math
import re
import subprocess
import sys
from pathlib import Path

# RAMs up to this size are left to Yosys and mapped to flops, as in synthesis
MAX_FLOP_BITS = 4096

# Geometry and timing of the ASAP7 fakeram (FakeRAM 2.0 as shipped with the
# platform). Lengths in um, times in ns, capacitances in pF.
TRACK = 0.048
PIN_SIZE = 0.024
PIN_PITCH = 2 * TRACK
SNAP_X = 0.190
SNAP_Y = 1.400
AREA_PER_BIT = 0.043
MIN_WIDTH = 5.7
STRIPE_WIDTH = 0.096
STRIPE_PITCH = 0.768
CLOCK_TO_OUTPUT = 0.218
SETUP = 0.050
HOLD = 0.050
INPUT_CAP = 0.005
CLOCK_CAP = 0.025
MAX_CAP = 0.500
SLEWS = (0.009, 0.227)
LOADS = (0.005, 0.500)


def find_rams(out, top, params, sources):
    """Depth and width of every RAM wrapper instance, as Yosys elaborates it for the flow."""
    args = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions", "--top", top]
    names = params.split()
    for name, value in zip(names[0::2], names[1::2]):
        args += ["-G", f"{name}={value}"]
    script = (
        f"read_slang {' '.join(args)} {' '.join(sources)}; hierarchy -top {top}; "
        f"proc rz_ram_*; memory_collect rz_ram_*; tee -q -o {out / 'dump.txt'} dump -m rz_ram_*/t:$mem_v2"
    )
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"yosys failed on {top}:\n{result.stderr}")

    rams = []
    module = width = None
    for line in (out / "dump.txt").read_text().splitlines():
        fields = line.split()
        if fields[:1] == ["module"]:
            module = fields[1].lstrip("\\")
        elif fields[:2] == ["parameter", "\\WIDTH"]:
            width = int(fields[2])
        elif fields[:2] == ["parameter", "\\SIZE"]:
            rams.append((module, int(fields[2]), width))
    return rams


def kind_of(module):
    match = re.match(r"(rz_ram_sp|rz_ram_1r1w)\$", module)
    if not match:
        sys.exit(f"unknown RAM wrapper {module}")
    return match.group(1)


def address_bits(depth):
    return max(1, math.ceil(math.log2(depth)))


def pins_of(kind, depth, width):
    """Signal pins as name, bits and direction, in the order they go down the left edge."""
    abits = address_bits(depth)
    if kind == "rz_ram_sp":
        controls = [("addr_i", abits, "INPUT"), ("we_i", 0, "INPUT"), ("req_i", 0, "INPUT")]
    else:
        controls = [
            ("waddr_i", abits, "INPUT"),
            ("raddr_i", abits, "INPUT"),
            ("we_i", 0, "INPUT"),
            ("re_i", 0, "INPUT"),
        ]
    return [("rdata_o", width, "OUTPUT"), ("wdata_i", width, "INPUT")] + controls + [("clk_i", 0, "INPUT")]


def pin_labels(pins):
    for name, bits, direction in pins:
        if bits == 0:
            yield name, direction
        else:
            for bit in range(bits):
                yield f"{name}[{bit}]", direction


def snap(value, grid):
    return math.ceil(value / grid - 1e-9) * grid


def macro_size(count, bits):
    # The pins sit on one edge, so a wide word makes a tall, narrow macro
    area = bits * AREA_PER_BIT
    height = snap(max(count * PIN_PITCH + 2 * TRACK, math.sqrt(area)), SNAP_Y)
    width = snap(max(area / height, MIN_WIDTH), SNAP_X)
    return width, height


def write_lef(path, cell, kind, depth, width):
    labels = list(pin_labels(pins_of(kind, depth, width)))
    size_x, size_y = macro_size(len(labels), depth * width)
    pitch = math.floor((size_y - 2 * TRACK) / len(labels) / TRACK) * TRACK
    lines = [
        "VERSION 5.7 ;",
        'BUSBITCHARS "[]" ;',
        f"MACRO {cell}",
        f"  FOREIGN {cell} 0 0 ;",
        "  SYMMETRY X Y R90 ;",
        f"  SIZE {size_x:.3f} BY {size_y:.3f} ;",
        "  CLASS BLOCK ;",
    ]
    for index, (label, direction) in enumerate(labels):
        y = TRACK + index * pitch
        lines += [
            f"  PIN {label}",
            f"    DIRECTION {direction} ;",
            "    USE SIGNAL ;",
            "    SHAPE ABUTMENT ;",
            "    PORT",
            "      LAYER M4 ;",
            f"      RECT 0.000 {y:.3f} {PIN_SIZE:.3f} {y + PIN_SIZE:.3f} ;",
            "    END",
            f"  END {label}",
        ]

    # Power stripes across the macro on M4, VDD and VSS taking turns
    for net, use, offset in (("VSS", "GROUND", 0.0), ("VDD", "POWER", STRIPE_PITCH / 2)):
        lines += [f"  PIN {net}", "    DIRECTION INOUT ;", f"    USE {use} ;", "    PORT", "      LAYER M4 ;"]
        y = offset
        while y + STRIPE_WIDTH <= size_y:
            lines.append(f"      RECT {TRACK:.3f} {y:.3f} {size_x - TRACK:.3f} {y + STRIPE_WIDTH:.3f} ;")
            y += STRIPE_PITCH
        lines += ["    END", f"  END {net}"]

    lines.append("  OBS")
    for layer in ("M1", "M2", "M3", "M4"):
        lines += [f"    LAYER {layer} ;", f"    RECT 0 0 {size_x:.3f} {size_y:.3f} ;"]
    lines += ["  END", f"END {cell}", "", "END LIBRARY"]
    path.write_text("\n".join(lines) + "\n")
    return size_x * size_y


def table(values):
    return ", ".join(f"{value:.3f}" for value in values)


def constraint(kind, value):
    rows = f'"{table([value, value])}", "{table([value, value])}"'
    return [
        "      timing() {",
        "        related_pin : clk_i;",
        f"        timing_type : {kind};",
        f"        rise_constraint({kind}_template) {{ index_1 (\"{table(SLEWS)}\"); index_2 (\"{table(SLEWS)}\");"
        f" values ({rows}); }}",
        f"        fall_constraint({kind}_template) {{ index_1 (\"{table(SLEWS)}\"); index_2 (\"{table(SLEWS)}\");"
        f" values ({rows}); }}",
        "      }",
    ]


def write_lib(path, cell, kind, depth, width, area):
    abits = address_bits(depth)
    lines = [
        f"library({cell}) {{",
        "  technology (cmos);",
        "  delay_model : table_lookup;",
        '  time_unit : "1ns";',
        '  voltage_unit : "1V";',
        '  current_unit : "1uA";',
        '  leakage_power_unit : "1uW";',
        "  capacitive_load_unit (1,pf);",
        '  pulling_resistance_unit : "1kohm";',
        "  nom_process : 1;",
        "  nom_temperature : 25.000;",
        "  nom_voltage : 0.7;",
        f"  default_max_transition : {SLEWS[1]:.3f};",
        "  slew_lower_threshold_pct_fall : 20.000;",
        "  slew_upper_threshold_pct_fall : 80.000;",
        "  slew_lower_threshold_pct_rise : 20.000;",
        "  slew_upper_threshold_pct_rise : 80.000;",
        "  input_threshold_pct_fall : 50.000;",
        "  input_threshold_pct_rise : 50.000;",
        "  output_threshold_pct_fall : 50.000;",
        "  output_threshold_pct_rise : 50.000;",
        "  lu_table_template(delay_template) {",
        "    variable_1 : input_net_transition;",
        "    variable_2 : total_output_net_capacitance;",
        '    index_1 ("1000, 1001");',
        '    index_2 ("1000, 1001");',
        "  }",
        "  lu_table_template(slew_template) {",
        "    variable_1 : total_output_net_capacitance;",
        '    index_1 ("1000, 1001");',
        "  }",
    ]
    for name in ("setup_rising", "hold_rising"):
        lines += [
            f"  lu_table_template({name}_template) {{",
            "    variable_1 : related_pin_transition;",
            "    variable_2 : constrained_pin_transition;",
            '    index_1 ("1000, 1001");',
            '    index_2 ("1000, 1001");',
            "  }",
        ]
    for name, bits in (("data", width), ("address", abits)):
        lines += [
            f"  type ({cell}_{name}) {{ base_type : array; data_type : bit; bit_width : {bits};"
            f" bit_from : {bits - 1}; bit_to : 0; downto : true; }}"
        ]
    delay = f'"{table([CLOCK_TO_OUTPUT] * 2)}", "{table([CLOCK_TO_OUTPUT] * 2)}"'
    lines += [
        f"  cell({cell}) {{",
        f"    area : {area:.3f};",
        "    interface_timing : true;",
        f"    memory() {{ type : ram; address_width : {abits}; word_width : {width}; }}",
        "    pin(clk_i) {",
        "      direction : input;",
        f"      capacitance : {CLOCK_CAP:.3f};",
        "      clock : true;",
        "    }",
        "    bus(rdata_o) {",
        f"      bus_type : {cell}_data;",
        "      direction : output;",
        f"      max_capacitance : {MAX_CAP:.3f};",
        "      timing() {",
        "        related_pin : clk_i;",
        "        timing_type : rising_edge;",
        "        timing_sense : non_unate;",
        f'        cell_rise(delay_template) {{ index_1 ("{table(SLEWS)}"); index_2 ("{table(LOADS)}");'
        f" values ({delay}); }}",
        f'        cell_fall(delay_template) {{ index_1 ("{table(SLEWS)}"); index_2 ("{table(LOADS)}");'
        f" values ({delay}); }}",
        f'        rise_transition(slew_template) {{ index_1 ("{table(LOADS)}"); values ("{table(SLEWS)}"); }}',
        f'        fall_transition(slew_template) {{ index_1 ("{table(LOADS)}"); values ("{table(SLEWS)}"); }}',
        "      }",
        "    }",
    ]
    for name, bits, direction in pins_of(kind, depth, width):
        if direction != "INPUT" or name == "clk_i":
            continue
        if bits == 0:
            lines.append(f"    pin({name}) {{")
        else:
            group = "data" if name == "wdata_i" else "address"
            lines += [f"    bus({name}) {{", f"      bus_type : {cell}_{group};"]
        lines += ["      direction : input;", f"      capacitance : {INPUT_CAP:.3f};"]
        lines += constraint("setup_rising", SETUP) + constraint("hold_rising", HOLD)
        lines.append("    }")
    lines += ["  }", "}"]
    path.write_text("\n".join(lines) + "\n")


def main():
    if len(sys.argv) < 5:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    top, params, sources = sys.argv[2], sys.argv[3], sys.argv[4:]
    out.mkdir(parents=True, exist_ok=True)
    for old in list(out.glob("*.lef")) + list(out.glob("*.lib")):
        old.unlink()

    cells = {}
    mapping = []
    for module, depth, width in find_rams(out, top, params, sources):
        if depth * width <= MAX_FLOP_BITS:
            continue
        kind = kind_of(module)
        cell = f"{kind}_{depth}x{width}"
        if cell not in cells:
            area = write_lef(out / f"{cell}.lef", cell, kind, depth, width)
            write_lib(out / f"{cell}.lib", cell, kind, depth, width, area)
            cells[cell] = area
        mapping.append(f"{module} {cell}")
    (out / "rams.txt").write_text("".join(line + "\n" for line in mapping))
    for cell, area in sorted(cells.items()):
        print(f"{cell} {area:.1f} um2")
    return 0


if __name__ == "__main__":
    sys.exit(main())
