#!/usr/bin/env python3
# Port-only Liberty view of a block netlist

import re
import sys

netlist, block, liberty = sys.argv[1:4]
print(f"block_lib: ports of {block} from {netlist}")

# Read the port declarations of the block's module
with open(netlist) as file:
    text = file.read()
module = re.search(rf"^module {re.escape(block)}\s*\(.*?^endmodule", text, re.S | re.M)
if not module:
    sys.exit(f"block_lib: module {block} not found in {netlist}")
ports = re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;", module.group(0), re.M)
if not ports:
    sys.exit(f"block_lib: module {block} has no ports")

# Write one cell with a pin or bus per port and no timing
# Yosys needs only the pins to bind an instance of the block when the top is synthesized.
widths = sorted({int(msb) - int(lsb) + 1 for _, msb, lsb, _ in ports if msb})
lines = [f"library ({block}) {{", "  delay_model : table_lookup;", '  time_unit : "1ps";',
         "  capacitive_load_unit (1, ff);"]
for width in widths:
    lines += [f"  type (bus_{width}) {{", "    base_type : array;", "    data_type : bit;",
              f"    bit_width : {width};", f"    bit_from : {width - 1};", "    bit_to : 0;",
              "    downto : true;", "  }"]
lines.append(f"  cell ({block}) {{")
for direction, msb, lsb, name in ports:
    if msb:
        if int(lsb) != 0 or int(msb) < int(lsb):
            sys.exit(f"block_lib: port {name}[{msb}:{lsb}] of {block} does not count down to 0")
        lines += [f"    bus ({name}) {{", f"      bus_type : bus_{int(msb) + 1};",
                  f"      direction : {direction};", "    }"]
    else:
        lines += [f"    pin ({name}) {{", f"      direction : {direction};", "    }"]
lines += ["  }", "}"]
with open(liberty, "w") as file:
    file.write("\n".join(lines) + "\n")
print(f"block_lib: wrote {len(ports)} ports to {liberty}")
